// Testbench of hfs_regs, scenario chosen by +test
module hfs_regs_tb
  import hfs_pkg::*;
#(
    parameter bit SMALL = 1'b0
);

  localparam hfs_cfg_t CFG = SMALL ? HFS_CFG_SMALL : HFS_CFG_LARGE;
  localparam int unsigned WATCHDOG = 2_000_000;

  // Register offsets used by the scenarios (the map test takes every offset from the table)
  localparam logic [15:0] R_COMMIT = 16'h0008;
  localparam logic [15:0] R_COMMIT_STATUS = 16'h000C;
  localparam logic [15:0] R_TABLE_STATUS = 16'h0010;
  localparam logic [15:0] R_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] R_IRQ_STATUS = 16'h0018;
  localparam logic [15:0] R_COUNTER_CLEAR = 16'h001C;
  localparam logic [15:0] R_SNAP_CTRL = 16'h0020;
  localparam logic [15:0] R_SNAP_STATUS = 16'h0024;
  localparam logic [15:0] R_MOVE_LOG = 16'h0028;
  localparam logic [15:0] R_MOVE_LEVEL = 16'h002C;
  localparam logic [15:0] R_ACQ_MODE = 16'h0240;
  localparam logic [15:0] R_ACQ_PN = 16'h0244;
  localparam logic [15:0] R_ACQ_PHASE = 16'h0248;
  localparam logic [15:0] R_EQ_CTRL = 16'h0340;
  localparam logic [15:0] R_FE_GAIN = 16'h0800;
  localparam logic [15:0] R_FE_LEVEL = 16'h0804;
  localparam logic [15:0] R_ACQ_STATE = 16'h0840;
  localparam logic [15:0] R_ACQ_PEAK_LO = 16'h0844;
  localparam logic [15:0] R_ACQ_PEAK_HI = 16'h0848;
  localparam logic [15:0] R_TRK_CFO = 16'h0860;
  localparam logic [15:0] R_MER = 16'h0868;
  localparam logic [15:0] R_FRAME_COUNT = 16'h0880;
  localparam logic [15:0] R_DROP_COUNT = 16'h0884;
  localparam logic [15:0] R_LOSS_COUNT = 16'h088C;
  localparam logic [15:0] R_STAGE = 16'h1000;
  localparam logic [15:0] R_ACTIVE = 16'h1400;
  localparam logic [15:0] R_SNAP_POS = 16'h1800;
  localparam logic [15:0] R_SNAP_RE = 16'h1900;
  localparam logic [15:0] R_SNAP_IM = 16'h1A00;

  // Commit status bits
  localparam int unsigned CS_BUSY = 0;
  localparam int unsigned CS_PENDING = 1;
  localparam int unsigned CS_VALID = 2;
  localparam int unsigned CS_BANK = 3;
  localparam int unsigned CS_DIRTY = 4;
  localparam int unsigned CS_REJECTED = 8;
  localparam int unsigned CS_ERR_LENGTH = 9;
  localparam int unsigned CS_ERR_POLY = 10;
  localparam int unsigned CS_ERR_ENTRY = 11;
  localparam int unsigned CS_ERR_COUNT = 12;

  // Interrupt bits
  localparam int unsigned IRQ_FRAME_DROP = 3;
  localparam int unsigned IRQ_COMMIT_DONE = 10;
  localparam int unsigned IRQ_CONFIG_ERROR = 11;
  localparam int unsigned IRQ_SNAP_DONE = 12;
  localparam int unsigned IRQ_MOVE_LOST = 13;
  localparam int unsigned IRQ_BITS = 14;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DUT ports
  logic             [            15:0] paddr = '0;
  logic                                psel = 1'b0;
  logic                                penable = 1'b0;
  logic                                pwrite = 1'b0;
  logic             [            31:0] pwdata = '0;
  logic             [             3:0] pstrb = '0;
  logic             [             2:0] pprot = '0;
  logic             [            31:0] prdata;
  logic                                pready;
  logic                                pslverr;
  logic                                irq;
  hfs_regset_t                         cfg;
  logic                                cfg_commit;
  logic                                mode_commit;
  logic                                frame_valid = 1'b0;
  hfs_frame_event_t                    frame = '0;
  hfs_fe_status_t   [CFG.antennas-1:0] fe_status = '0;
  hfs_acq_status_t                     acq_status = '0;
  hfs_trk_status_t                     trk_status = '0;
  logic             [       MER_W-1:0] mer = '0;
  hfs_event_t                          events = '0;
  logic                                tap_valid = 1'b0;
  hfs_tap_beat_t                       tap = '0;
  hfs_tbl_rd_t                         tbl_acq_rd = '0;
  hfs_tbl_rsp_t                        tbl_acq_rsp;
  hfs_tbl_rd_t                         tbl_pnr_rd = '0;
  hfs_tbl_rsp_t                        tbl_pnr_rsp;
  hfs_slip_rd_t                        slip_rd = '0;
  hfs_slip_rsp_t                       slip_rsp;

  hfs_regs #(
      .CFG(CFG)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .paddr      (paddr),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .irq        (irq),
      .cfg        (cfg),
      .cfg_commit (cfg_commit),
      .mode_commit(mode_commit),
      .frame_valid(frame_valid),
      .frame      (frame),
      .fe_status  (fe_status),
      .acq_status (acq_status),
      .trk_status (trk_status),
      .mer        (mer),
      .events     (events),
      .tap_valid  (tap_valid),
      .tap        (tap),
      .tbl_acq_rd (tbl_acq_rd),
      .tbl_acq_rsp(tbl_acq_rsp),
      .tbl_pnr_rd (tbl_pnr_rd),
      .tbl_pnr_rsp(tbl_pnr_rsp),
      .slip_rd    (slip_rd),
      .slip_rsp   (slip_rsp)
  );

  // Check bookkeeping
  int     checks = 0;
  int     failures = 0;
  int     expected = -1;
  int     apb_protocol_errors = 0;
  int     unexpected_errors = 0;
  longint cycle = 0;
  string  test_name;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      if (failures <= 20) $display("check failed (cycle %0d): %s", cycle, what);
    end
  endtask

  task automatic finish();
    check(apb_protocol_errors == 0, $sformatf("%0d APB protocol errors", apb_protocol_errors));
    check(unexpected_errors == 0, $sformatf("%0d unexpected PSLVERR", unexpected_errors));
    if (failures == 0 && checks == expected) begin
      $display("%0d checks passed", checks);
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL %0d of %0d checks failed, %0d expected", failures, checks, expected);
    end
    $finish;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("RESULT: FAIL watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // Commit pulse monitor
  int cfg_commits = 0;
  int mode_commits = 0;

  always @(posedge clk) begin
    if (rst_n && cfg_commit) cfg_commits <= cfg_commits + 1;
    if (rst_n && mode_commit) mode_commits <= mode_commits + 1;
  end

  // APB master, driving the event and frame hooks in the first access cycle
  hfs_event_t       hook_events = '0;
  logic             hook_frame = 1'b0;
  hfs_frame_event_t hook_frame_event = '0;

  task automatic apb(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    int waits;

    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? strb : 4'b0000;
    @(negedge clk);
    penable = 1'b1;
    events  = hook_events;
    if (hook_frame) begin
      frame_valid = 1'b1;
      frame       = hook_frame_event;
    end
    waits = 0;
    do begin
      @(negedge clk);
      events      = '0;
      frame_valid = 1'b0;
      waits++;
    end while (!pready && waits < 8);
    if (waits != 1) apb_protocol_errors++;
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    if (pready) apb_protocol_errors++;
    hook_events = '0;
    hook_frame  = 1'b0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    logic        err;
    apb(1'b1, addr, data, 4'hF, unused, err);
    if (err) begin
      unexpected_errors++;
      $display("unexpected PSLVERR writing 0x%04h", addr);
    end
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data);
    logic err;
    apb(1'b0, addr, '0, 4'h0, data, err);
    if (err) begin
      unexpected_errors++;
      $display("unexpected PSLVERR reading 0x%04h", addr);
    end
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // Core reset for some cycles, then a read whose access phase starts while it is still low
  task automatic read_into_reset(input logic [15:0] addr, input int cycles);
    rst_n = 1'b0;
    wait_cycles(cycles);
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = addr;
    @(negedge clk);
    penable = 1'b1;
  endtask

  task automatic pulse_frame(input logic [15:0] index, input hfs_move_e move);
    @(negedge clk);
    frame_valid  = 1'b1;
    frame        = '0;
    frame.frame  = index;
    frame.move   = move;
    frame.locked = 1'b1;
    @(negedge clk);
    frame_valid = 1'b0;
  endtask

  task automatic set_locked(input bit locked);
    acq_status.state = locked ? HFS_ACQ_LOCKED : HFS_ACQ_SEARCH;
  endtask

  // Fibonacci generator step, s[n-1] taking the XOR of the tapped bits
  function automatic logic [8:0] lfsr_step(input logic [8:0] s, input logic [8:0] taps,
                                           input int n);
    logic [8:0] mask;
    logic       f;
    mask   = (n == 8) ? 9'h0FF : 9'h1FF;
    f      = ^(taps & s & mask);
    s      = (s & mask) >> 1;
    s[n-1] = f;
    return s & mask;
  endfunction

  function automatic logic [8:0] lfsr_advance(input logic [8:0] s, input logic [8:0] taps,
                                              input int n, input int steps);
    for (int i = 0; i < steps; i++) s = lfsr_step(s, taps, n);
    return s;
  endfunction

  // Primitive when the first return to the base comes after exactly L steps
  function automatic bit is_primitive(input logic [8:0] taps, input int n, input logic [8:0] base);
    logic [8:0] s;
    int         L;
    L = (1 << n) - 1;
    s = base;
    for (int i = 1; i <= L; i++) begin
      s = lfsr_step(s, taps, n);
      if (s == base) return (i == L);
      if (s == 0) return 1'b0;
    end
    return 1'b0;
  endfunction

  // Programming helpers
  task automatic program_mode(input int degree, input int pre, input int post,
                              input logic [8:0] taps, input logic [8:0] base, input int count,
                              input int margin);
    wr(R_ACQ_MODE, 32'(degree) | (32'(pre) << 8) | (32'(post) << 20));
    wr(R_ACQ_PN, 32'(taps) | (32'(base) << 16));
    wr(R_ACQ_PHASE, 32'(count) | (32'(margin) << 16));
  endtask

  task automatic stage_table(input logic [8:0] entries[], input int count);
    for (int k = 0; k < count; k++) wr(R_STAGE + 16'(4 * k), 32'(entries[k]));
  endtask

  task automatic read_status(output logic [31:0] status);
    rd(R_COMMIT_STATUS, status);
  endtask

  task automatic wait_idle(output logic [31:0] status);
    int polls;
    polls = 0;
    do begin
      read_status(status);
      polls++;
    end while (status[CS_BUSY] && polls < 2000);
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(2);
  endtask

  // Busy length of the next commit, measured on the sequencer's busy output
  int busy_cycles;
  bit busy_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_cycles <= 0;
    end else if (dut.commit_busy) begin
      busy_cycles <= busy_seen ? busy_cycles + 1 : 1;
      busy_seen   <= 1'b1;
    end
  end

  task automatic commit_and_time(output int cycles);
    busy_seen = 1'b0;
    wr(R_COMMIT, 32'h1);
    @(negedge clk);
    while (dut.commit_busy) @(negedge clk);
    cycles = busy_cycles;
    wait_cycles(2);
  endtask

  // Register table from the description (written by sw/gen_regs.py --table)
  typedef struct {
    logic [15:0] addr;
    logic [31:0] reset;
    logic [31:0] rw;
    logic [31:0] w1c;
    logic [31:0] w1p;
    logic [31:0] ro;
    bit          frozen;
    string       name;
  } reg_row_t;

  reg_row_t rows[$];

  // Table files start with one header line
  function automatic int open_table(input string path);
    int    fd;
    string header;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("RESULT: FAIL cannot open %s", path);
      $finish;
    end
    void'($fgets(header, fd));
    return fd;
  endfunction

  task automatic load_table();
    int       fd;
    int       n;
    int       frozen;
    int       pop;
    reg_row_t row;

    fd = open_table("regmap.txt");
    while (!$feof(
        fd
    )) begin
      n = $fscanf(
          fd,
          "%h %h %h %h %h %h %d %d %s\n",
          row.addr,
          row.reset,
          row.rw,
          row.w1c,
          row.w1p,
          row.ro,
          frozen,
          pop,
          row.name
      );
      if (n == 9) begin
        row.frozen = (frozen != 0);
        rows.push_back(row);
      end
    end
    $fclose(fd);
  endtask

  // Bounded fields (written by sw/gen_regs.py --limits)
  typedef struct {
    logic [15:0] addr;
    logic [31:0] mask;
    int          lsb;
    int          max;
  } limit_row_t;

  limit_row_t limits[$];

  task automatic load_limits();
    int         fd;
    int         n;
    limit_row_t row;
    string      name;

    fd = open_table("limits.txt");
    while (!$feof(
        fd
    )) begin
      n = $fscanf(fd, "%h %h %d %d %s\n", row.addr, row.mask, row.lsb, row.max, name);
      if (n == 5) limits.push_back(row);
    end
    $fclose(fd);
  endtask

  // A write value is legal when every bounded field of its register stays at its bound
  function automatic bit write_legal(input logic [15:0] addr, input logic [31:0] value);
    foreach (limits[i]) begin
      if (limits[i].addr == addr && ((value & limits[i].mask) >> limits[i].lsb) > limits[i].max)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // All ones with every bounded field at its bound
  function automatic logic [31:0] legal_ones(input logic [15:0] addr);
    logic [31:0] value;
    value = 32'hFFFF_FFFF;
    foreach (limits[i]) begin
      if (limits[i].addr == addr) begin
        value = (value & ~limits[i].mask) | ((32'(limits[i].max) << limits[i].lsb) & limits[i].mask);
      end
    end
    return value;
  endfunction

  function automatic bit is_mapped(input logic [15:0] addr);
    foreach (rows[i]) if (rows[i].addr == addr) return 1'b1;
    return 1'b0;
  endfunction

  task automatic run_map();
    logic [31:0] prior;
    logic [31:0] data;
    logic        err;
    logic        refused;
    int          held;
    int          plan;
    int          unmapped;
    logic [ 8:0] entry    [];
    logic [15:0] odd_addr [6 ] = '{16'h0001, 16'h0102, 16'h1003, 16'h2000, 16'h8000, 16'hFFFC};

    load_table();
    load_limits();
    check(rows.size() > 300, $sformatf("register table holds %0d rows", rows.size()));
    plan = 1;

    // A transfer held through reset completes only after the release
    read_into_reset(16'h0000, 3);
    held = 0;
    repeat (20) begin
      @(negedge clk);
      if (pready) held++;
    end
    check(held == 0, "PREADY stays low while in reset");
    rst_n = 1'b1;
    @(negedge clk);
    check(pready && !pslverr && prdata == 32'h4846_5344,
          "read held over the reset release completes with the ID");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    plan += 2;

    read_all_against_reset("first reset");
    plan += 1;

    // Access types (the request-only registers are exercised by the other scenarios)
    foreach (rows[i]) begin
      if (rows[i].rw == 0 && rows[i].w1c == 0 && rows[i].w1p != 0) continue;
      apb(1'b0, rows[i].addr, '0, 4'h0, prior, err);
      if (rows[i].rw == 0 && rows[i].w1c == 0) begin
        apb(1'b1, rows[i].addr, 32'hFFFF_FFFF, 4'hF, data, err);
        check(err, $sformatf("%s write to read-only answers PSLVERR", rows[i].name));
        apb(1'b0, rows[i].addr, '0, 4'h0, data, err);
        check(data == prior, $sformatf("%s unchanged by a refused write", rows[i].name));
        plan += 2;
      end else if (rows[i].rw == 0) begin
        apb(1'b1, rows[i].addr, 32'hFFFF_FFFF, 4'hF, data, err);
        check(!err, $sformatf("%s W1C write accepted", rows[i].name));
        apb(1'b0, rows[i].addr, '0, 4'h0, data, err);
        check(data == (prior & ~rows[i].w1c), $sformatf("%s cleared by W1C", rows[i].name));
        plan += 2;
      end else begin
        logic [31:0] ones;
        ones = legal_ones(rows[i].addr);
        apb(1'b1, rows[i].addr, ones, 4'hF, data, err);
        check(!err, $sformatf("%s write accepted", rows[i].name));
        apb(1'b0, rows[i].addr, '0, 4'h0, data, err);
        check((data & rows[i].rw) == (ones & rows[i].rw), $sformatf(
              "%s ones 0x%08h", rows[i].name, data));
        wr(rows[i].addr, 32'h0);
        apb(1'b0, rows[i].addr, '0, 4'h0, data, err);
        check((data & rows[i].rw) == 0, $sformatf("%s zeros 0x%08h", rows[i].name, data));
        apb(1'b1, rows[i].addr, ones, 4'b0101, data, err);
        apb(1'b0, rows[i].addr, '0, 4'h0, data, err);
        check((data & rows[i].rw) == (ones & rows[i].rw & 32'h00FF_00FF), $sformatf(
              "%s PSTRB 0101 0x%08h", rows[i].name, data));

        // A walking one past a field's bound is refused and changes nothing
        for (int b = 0; b < 32; b++) begin
          if (!rows[i].rw[b]) continue;
          apb(1'b0, rows[i].addr, '0, 4'h0, prior, err);
          apb(1'b1, rows[i].addr, 32'h1 << b, 4'hF, data, refused);
          apb(1'b0, rows[i].addr, '0, 4'h0, data, err);
          if (write_legal(rows[i].addr, 32'h1 << b)) begin
            check(!refused && (data & rows[i].rw) == (32'h1 << b), $sformatf(
                  "%s walking one at bit %0d: 0x%08h", rows[i].name, b, data));
          end else begin
            check(refused && data == prior, $sformatf(
                  "%s walking one at bit %0d past its bound: err %0d, 0x%08h",
                  rows[i].name,
                  b,
                  refused,
                  data
                  ));
          end
        end
        wr(rows[i].addr, rows[i].reset);
        apb(1'b0, rows[i].addr, '0, 4'h0, data, err);
        check((data & rows[i].rw) == (rows[i].reset & rows[i].rw), $sformatf(
              "%s restored 0x%08h", rows[i].name, data));
        plan += 5 + $countones(rows[i].rw);
      end
    end

    // Every bound: the largest value is taken, one more is refused
    foreach (limits[i]) begin
      logic [31:0] at_max;
      logic [31:0] past_max;
      at_max   = (32'(limits[i].max) << limits[i].lsb) & limits[i].mask;
      past_max = (32'(limits[i].max + 1) << limits[i].lsb) & limits[i].mask;
      apb(1'b1, limits[i].addr, at_max, 4'hF, data, err);
      apb(1'b0, limits[i].addr, '0, 4'h0, prior, err);
      check((prior & limits[i].mask) == at_max, $sformatf(
            "bound of 0x%04h taken: 0x%08h", limits[i].addr, prior));
      apb(1'b1, limits[i].addr, past_max, 4'hF, data, err);
      check(err, $sformatf("one past the bound of 0x%04h answers PSLVERR", limits[i].addr));
      apb(1'b0, limits[i].addr, '0, 4'h0, data, err);
      check(data == prior, $sformatf("0x%04h unchanged by a write past its bound", limits[i].addr));
      wr(limits[i].addr, 32'h0);
    end
    check(limits.size() > 0, $sformatf("%0d bounded fields", limits.size()));
    plan += 3 * limits.size() + 1;

    // Unmapped and misaligned addresses
    unmapped = 0;
    for (int a = 0; a < 16'h2000; a += 4) begin
      if (is_mapped(16'(a))) continue;
      apb(1'b0, 16'(a), '0, 4'h0, data, err);
      check(err && data == 0, $sformatf("read of unmapped 0x%04h", a));
      apb(1'b1, 16'(a), 32'hFFFF_FFFF, 4'hF, data, err);
      check(err, $sformatf("write of unmapped 0x%04h", a));
      unmapped++;
    end
    foreach (odd_addr[i]) begin
      apb(1'b0, odd_addr[i], '0, 4'h0, data, err);
      check(err, $sformatf("read of 0x%04h", odd_addr[i]));
      apb(1'b1, odd_addr[i], 32'hFFFF_FFFF, 4'hF, data, err);
      check(err, $sformatf("write of 0x%04h", odd_addr[i]));
    end
    plan += 2 * unmapped + 2 * 6;

    // Frozen registers while a commit waits for its boundary
    program_mode(8, 82, 83, 9'h01D, 9'h001, 1, 0);
    wr(R_STAGE, 32'h1);
    set_locked(1'b1);
    wr(R_COMMIT, 32'h1);
    wait_cycles(600);
    read_status(data);
    check(data[CS_BUSY] && data[CS_PENDING], "commit pending while locked without a boundary");
    plan += 1;
    foreach (rows[i]) begin
      if (!rows[i].frozen) continue;
      apb(1'b0, rows[i].addr, '0, 4'h0, prior, err);
      apb(1'b1, rows[i].addr, ~prior, 4'hF, data, err);
      check(err, $sformatf("%s refused while busy", rows[i].name));
      apb(1'b0, rows[i].addr, '0, 4'h0, data, err);
      check(data == prior, $sformatf("%s unchanged while busy", rows[i].name));
      plan += 2;
    end

    // Reset in mid-commit, then an access in the first cycle after it
    pulse_frame(16'd7, HFS_MOVE_NONE);
    wait_cycles(100);
    check(dut.commit_busy, "commit still rebuilding its tables");
    @(negedge clk);
    read_into_reset(R_ACQ_MODE, 4);
    rst_n = 1'b1;
    @(negedge clk);
    check(pready && !pslverr && prdata == 32'h0530_5208, "first access after a mid-commit reset");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    check(cfg.acq.mode.degree == 8 && cfg.acq.pn_taps == 0 && !dut.commit_busy,
          "active set and sequencer back at reset");
    plan += 3;
    acq_status = '0;
    read_all_against_reset("mid-commit reset");
    plan += 1;

    // Every configuration field reaches its own bits of cfg
    check_cfg_places(plan);
    expected = plan + 2;
  endtask

  // Place of one configuration field in cfg
  typedef struct {
    logic [15:0] addr;
    int lsb;
    int width;
    int offset;
  } place_t;

  place_t places[$];

  task automatic check_cfg_places(inout int plan);
    int                             fd;
    int                             n;
    int                             lsb;
    int                             width;
    int                             offset;
    logic [                   15:0] addr;
    logic [                   31:0] status;
    logic [                   31:0] value    [logic [15:0]];
    logic [$bits(hfs_regset_t)-1:0] cfg_bits;

    fd = open_table("cfgmap.txt");
    while (!$feof(
        fd
    )) begin
      n = $fscanf(fd, "%h %d %d %d\n", addr, lsb, width, offset);
      if (n == 4) places.push_back('{addr, lsb, width, offset});
    end
    $fclose(fd);

    foreach (places[i]) begin
      if (value.exists(places[i].addr)) continue;
      foreach (rows[r])
      if (rows[r].addr == places[i].addr) value[places[i].addr] = $urandom() & rows[r].rw;
    end
    value[R_ACQ_MODE]  = 32'h0530_5208;
    value[R_ACQ_PN]    = 32'h0001_001D;
    value[R_ACQ_PHASE] = 32'h0014_0001;
    foreach (value[a]) wr(a, value[a]);
    foreach (value[a]) begin
      logic [31:0] data;
      rd(a, data);
      check(data == value[a], $sformatf(
            "0x%04h reads 0x%08h after writing 0x%08h", a, data, value[a]));
    end
    plan += value.size();
    wr(R_STAGE, 32'h1);
    wr(R_COMMIT, 32'h1);
    wait_idle(status);
    check(!status[CS_REJECTED] && status[CS_VALID], "commit of random configuration values");
    cfg_bits = cfg;
    foreach (places[i]) begin
      logic [31:0] want;
      logic [31:0] seen;
      want = (value[places[i].addr] >> places[i].lsb) & ((32'h1 << places[i].width) - 1);
      seen = 32'(cfg_bits >> places[i].offset) & ((32'h1 << places[i].width) - 1);
      check(want == seen, $sformatf(
            "field at 0x%04h bit %0d: cfg holds 0x%0h, register 0x%0h",
            places[i].addr,
            places[i].lsb,
            seen,
            want
            ));
    end
    plan += 1 + places.size();
    check(places.size() > 100, $sformatf("%0d configuration fields placed", places.size()));
    plan += 1;
  endtask

  // Acquisition table and slip map, each answer taken a cycle after its index
  task automatic read_entry(input int index);
    @(negedge clk);
    tbl_acq_rd.index = 8'(index);
    @(negedge clk);
  endtask

  task automatic read_slip(input int diff);
    @(negedge clk);
    slip_rd.diff = 9'(diff);
    @(negedge clk);
  endtask

  // Table check: both read ports and both banks against the expected entries and shifts
  task automatic check_tables(input logic [8:0] entries[], input int shifts[], input string what);
    logic [31:0] active;
    logic [31:0] staged;

    foreach (entries[k]) begin
      @(negedge clk);
      tbl_acq_rd.index = 8'(k);
      tbl_pnr_rd.index = 8'(k);
      @(negedge clk);
      check(
          tbl_acq_rsp.state == entries[k] && tbl_acq_rsp.shift == 9'(shifts[k]) &&
            tbl_pnr_rsp == tbl_acq_rsp,
          $sformatf(
          "%s entry %0d: port state 0x%03h shift %0d, expected 0x%03h %0d",
          what,
          k,
          tbl_acq_rsp.state,
          tbl_acq_rsp.shift,
          entries[k],
          shifts[k]
          ));
      rd(R_ACTIVE + 16'(4 * k), active);
      rd(R_STAGE + 16'(4 * k), staged);
      check(active == 32'(entries[k]) && staged == 32'(entries[k]), $sformatf(
            "%s entry %0d: active 0x%03h staging 0x%03h", what, k, active, staged));
    end
  endtask

  task automatic shifted_table(input int shifts[], output logic [8:0] entries[]);
    entries = new[shifts.size()];
    foreach (shifts[k]) entries[k] = lfsr_advance(9'h001, 9'h01D, 8, shifts[k]);
  endtask

  // Reads of the active page, entry i modulo the table size, against the table in force
  task automatic read_active(input logic [8:0] entries[], input int count, output int wrong);
    logic [31:0] data;
    wrong = 0;
    for (int i = 0; i < count; i++) begin
      rd(R_ACTIVE + 16'(4 * (i % entries.size())), data);
      if (data != 32'(entries[i%entries.size()])) wrong++;
    end
  endtask

  task automatic run_commit();
    logic [31:0] data;
    logic [31:0] status;
    logic        err;
    int          cycles;
    int          plan;
    int          shifts_a [] = '{0, 17, 100, 200};
    int          shifts_b [] = '{5, 60, 61, 250};
    int          shifts_ab[] = '{5, 60, 100, 250};
    int          shifts_bb[] = '{5, 60, 100, 200};
    logic [ 8:0] table_a  [];
    logic [ 8:0] table_b  [];
    logic [ 8:0] table_ab [];
    logic [ 8:0] table_bb [];

    plan = 0;
    shifted_table(shifts_a, table_a);
    shifted_table(shifts_b, table_b);
    shifted_table(shifts_ab, table_ab);
    shifted_table(shifts_bb, table_bb);

    // Mode commit while unlocked takes effect at once
    set_locked(1'b0);
    program_mode(8, 82, 83, 9'h01D, 9'h001, 4, 20);
    stage_table(table_a, 4);
    commit_and_time(cycles);
    check(cycles == 255 + 4 + 262, $sformatf("unlocked mode commit busy %0d cycles", cycles));
    check(cfg_commits == 1 && mode_commits == 1, "one commit pulse and one mode-commit pulse");
    check(
        cfg.acq.phase_count == 4 && cfg.acq.pn_taps == 9'h01D && cfg.acq.margin == 20 &&
          cfg.acq.mode.pre_len == 82,
        "active set follows the shadow set");
    read_status(status);
    check(status[CS_VALID] && status[CS_BANK] && !status[CS_DIRTY] && !status[CS_REJECTED],
          $sformatf("after the first commit status 0x%08h", status));
    check_tables(table_a, shifts_a, "table A");
    plan += 4 + 2 * 4;

    // A commit of unrelated fields: two busy cycles, no mode pulse, banks untouched
    wr(R_EQ_CTRL, 32'h0000_2301);
    commit_and_time(cycles);
    check(cycles == 2, $sformatf("unlocked plain commit busy %0d cycles", cycles));
    check(cfg_commits == 2 && mode_commits == 1, "plain commit gives no mode pulse");
    check(cfg.eq.csi_scale == 8'h23 && cfg.eq.constellation == 2'd1, "plain commit applied");
    read_status(status);
    check(status[CS_VALID] && status[CS_BANK], "plain commit keeps the bank");
    plan += 4;

    // Locked: the commit waits for the boundary, and cfg changes after the event's cycle
    set_locked(1'b1);
    wr(R_EQ_CTRL, 32'h0000_4502);
    wr(R_COMMIT, 32'h1);
    wait_cycles(300);
    check(cfg.eq.csi_scale == 8'h23 && cfg_commits == 2, "locked commit waits for a boundary");
    read_status(status);
    check(status[CS_BUSY] && status[CS_PENDING], "locked commit pending");
    @(negedge clk);
    frame_valid = 1'b1;
    frame       = '0;
    frame.frame = 16'd40;
    check(cfg.eq.csi_scale == 8'h23, "old set during the boundary cycle");
    @(negedge clk);
    frame_valid = 1'b0;
    check(cfg.eq.csi_scale == 8'h45 && cfg_commit && !mode_commit,
          "new set and commit pulse in the cycle after the boundary");
    plan += 4;

    // A table commit, then an unrelated commit, both while locked
    stage_table(table_b, 4);
    wr(R_COMMIT, 32'h1);
    wait_cycles(400);
    read_status(status);
    check(status[CS_PENDING] && status[CS_DIRTY], "table commit pending with staging dirty");
    pulse_frame(16'd41, HFS_MOVE_NONE);
    wait_idle(status);
    check(!status[CS_BANK] && status[CS_VALID] && mode_commits == 2, $sformatf(
          "table commit swapped the banks, status 0x%08h", status));
    wr(R_EQ_CTRL, 32'h0000_6703);
    wr(R_COMMIT, 32'h1);
    wait_cycles(50);
    pulse_frame(16'd42, HFS_MOVE_NONE);
    wait_idle(status);
    check(
        !status[CS_BANK] && status[CS_VALID] && !status[CS_DIRTY] && cfg_commits == 5 &&
          mode_commits == 2 && cfg.eq.csi_scale == 8'h67,
        $sformatf("unrelated commit kept the new table, status 0x%08h", status));
    check_tables(table_b, shifts_b, "table commit then plain commit");
    plan += 3 + 2 * 4;

    // Pending commit: A waits for the boundary while software starts on B
    wr(R_EQ_CTRL, 32'h0000_8900);
    wr(R_STAGE + 16'd8, 32'(table_a[2]));
    wr(R_COMMIT, 32'h1);
    apb(1'b1, R_EQ_CTRL, 32'h0000_AB00, 4'hF, data, err);
    check(err, "configuration write refused while A is frozen");
    apb(1'b1, R_STAGE + 16'd12, 32'(table_a[3]), 4'hF, data, err);
    check(err, "staging write refused while A is frozen");
    apb(1'b1, R_COMMIT, 32'h1, 4'hF, data, err);
    check(err, "second commit request refused while busy");
    rd(R_EQ_CTRL, data);
    check(data == 32'h0000_8900, "shadow still holds A");
    rd(R_STAGE + 16'd12, data);
    check(data == 32'(table_b[3]), "staging entry 3 still holds A's value");
    wait_cycles(400);
    read_status(status);
    check(status[CS_BUSY] && status[CS_PENDING], "A pending after its walk");
    pulse_frame(16'd43, HFS_MOVE_NONE);
    apb(1'b1, R_STAGE + 16'd1020, 32'h0AA, 4'hF, data, err);
    check(err && dut.commit_busy, "write during the refill refused, not overwritten later");
    wait_idle(status);
    check(status[CS_BANK] && cfg.eq.csi_scale == 8'h89 && mode_commits == 3, "A applied");
    check_tables(table_ab, shifts_ab, "pending A");
    rd(R_STAGE + 16'd1020, data);
    check(data == 32'h0, "entry 255 holds the refilled value");
    wr(R_EQ_CTRL, 32'h0000_AB00);
    wr(R_STAGE + 16'd12, 32'(table_a[3]));
    rd(R_STAGE + 16'd12, data);
    check(data == 32'(table_a[3]), "B's staging write lands after the freeze");
    wr(R_COMMIT, 32'h1);
    wait_cycles(400);
    pulse_frame(16'd44, HFS_MOVE_NONE);
    wait_idle(status);
    check(cfg.eq.csi_scale == 8'hAB && !status[CS_BANK] && mode_commits == 4, "B applied");
    check_tables(table_bb, shifts_bb, "pending B");
    plan += 11 + 2 * 4 + 2 * 4;

    // A boundary during the walk is not used, the next one applies the commit
    wr(R_STAGE, 32'(table_bb[0]));
    wr(R_COMMIT, 32'h1);
    wait_cycles(20);
    pulse_frame(16'd45, HFS_MOVE_NONE);
    wait_cycles(400);
    check(cfg_commits == 7 && dut.commit_pending, "boundary during the walk not used");
    pulse_frame(16'd46, HFS_MOVE_NONE);
    wait_idle(status);
    check(cfg_commits == 8 && mode_commits == 5, "commit applied at the following boundary");
    check_tables(table_bb, shifts_bb, "restaged entry");
    plan += 2 + 2 * 4;

    // Lock lost while pending: the commit applies at once
    wr(R_EQ_CTRL, 32'h0000_CD00);
    wr(R_COMMIT, 32'h1);
    wait_cycles(50);
    check(cfg.eq.csi_scale == 8'hAB, "pending while locked");
    set_locked(1'b0);
    wait_cycles(3);
    check(cfg.eq.csi_scale == 8'hCD, "applied once the lock is lost");
    plan += 2;

    // A rejected commit leaves the active set and the tables alone
    wr(R_IRQ_STATUS, 32'hFFFF_FFFF);
    program_mode(8, 82, 83, 9'h001, 9'h001, 4, 20);
    busy_seen = 1'b0;
    commit_and_time(cycles);
    read_status(status);
    check(
        status[CS_REJECTED] && status[CS_ERR_POLY] && status[CS_VALID] &&
          cfg.acq.pn_taps == 9'h01D && cfg_commits == 9,
        $sformatf("non-primitive commit rejected, status 0x%08h", status));
    check(cycles == 2 + 255, $sformatf("rejected walk busy %0d cycles", cycles));
    rd(R_IRQ_STATUS, data);
    check(data[IRQ_CONFIG_ERROR] && !data[IRQ_COMMIT_DONE], "config error raised");
    check_tables(table_bb, shifts_bb, "after the rejection");
    plan += 3 + 2 * 4;

    expected = plan + 2;
  endtask

  task automatic pulse_events(input hfs_event_t ev, input int times);
    repeat (times) begin
      @(negedge clk);
      events = ev;
      @(negedge clk);
      events = '0;
    end
  endtask

  function automatic hfs_event_t event_bit(input int b);
    hfs_event_t ev;
    ev = '0;
    case (b)
      0: ev.lock_gained = 1'b1;
      1: ev.lock_lost = 1'b1;
      2: ev.frame_done = 1'b1;
      3: ev.frame_drop = 1'b1;
      4: ev.fifo_flush = 1'b1;
      5: ev.fifo_overflow = 1'b1;
      6: ev.deadline_miss = 1'b1;
      7: ev.span_warn = 1'b1;
      8: ev.long_echo = 1'b1;
      9: ev.boundary_move = 1'b1;
      default: ev = '0;
    endcase
    return ev;
  endfunction

  task automatic send_taps(input logic [15:0] index, input logic antenna, input int count,
                           input int seed);
    for (int t = 0; t < count; t++) begin
      @(negedge clk);
      tap_valid        = 1'b1;
      tap              = '0;
      tap.frame        = index;
      tap.antenna      = antenna;
      tap.index        = 6'(t);
      tap.tap.pos      = 11'(seed + 3 * t - 20);
      tap.tap.value.re = 18'(seed * 1000 + t);
      tap.tap.value.im = 18'(-(seed * 77 + t));
      tap.last         = (t == count - 1);
    end
    @(negedge clk);
    tap_valid = 1'b0;
  endtask

  task automatic raise_irq_bit(input int b);
    logic [31:0] status;
    if (b < 10) begin
      pulse_events(event_bit(b), 1);
    end else if (b == IRQ_COMMIT_DONE) begin
      wr(R_EQ_CTRL, 32'h0000_1100);
      wr(R_COMMIT, 32'h1);
      wait_idle(status);
    end else if (b == IRQ_CONFIG_ERROR) begin
      wr(R_ACQ_MODE, 32'h0);
      wr(R_COMMIT, 32'h1);
      wait_idle(status);
      wr(R_ACQ_MODE, 32'h0530_5208);
    end else if (b == IRQ_SNAP_DONE) begin
      wr(R_SNAP_CTRL, 32'h1);
      pulse_frame(16'd3, HFS_MOVE_NONE);
      send_taps(16'd3, 1'b0, 2, 1);
    end else begin
      for (int m = 0; m < 9; m++) pulse_frame(16'(m), HFS_MOVE_EARLY);
      for (int m = 0; m < 8; m++) rd(R_MOVE_LOG, status);
    end
  endtask

  task automatic run_irq();
    logic       [31:0] data;
    logic       [31:0] status;
    logic              err;
    int                plan;
    hfs_event_t        ev;

    plan = 0;
    set_locked(1'b0);
    program_mode(8, 82, 83, 9'h01D, 9'h001, 1, 0);
    wr(R_STAGE, 32'h1);
    wr(R_COMMIT, 32'h1);
    wait_idle(status);
    check(!status[CS_REJECTED] && status[CS_VALID], "valid head mode committed");
    plan += 1;

    // Every flag: raised by its source, irq only through its own enable, cleared by W1C
    for (int b = 0; b < IRQ_BITS; b++) begin
      wr(R_IRQ_STATUS, 32'hFFFF_FFFF);
      wr(R_IRQ_ENABLE, ~(32'h1 << b));
      raise_irq_bit(b);
      rd(R_IRQ_STATUS, data);
      check(data[IRQ_BITS-1:0] == 14'(1 << b), $sformatf("flag %0d alone set: 0x%04h", b, data));
      wait_cycles(2);
      check(!irq, $sformatf("irq low with flag %0d masked", b));
      wr(R_IRQ_ENABLE, 32'h1 << b);
      wait_cycles(2);
      check(irq, $sformatf("irq high with flag %0d enabled", b));
      wr(R_IRQ_STATUS, 32'h1 << b);
      wait_cycles(2);
      rd(R_IRQ_STATUS, data);
      check(data == 0 && !irq, $sformatf("flag %0d cleared by W1C", b));
    end
    plan += 4 * IRQ_BITS;

    // W1C meeting a new event in the same cycle: the event wins
    wr(R_IRQ_ENABLE, 32'h0);
    pulse_events(event_bit(IRQ_FRAME_DROP), 1);
    ev          = event_bit(IRQ_FRAME_DROP);
    hook_events = ev;
    apb(1'b1, R_IRQ_STATUS, 32'h1 << IRQ_FRAME_DROP, 4'hF, data, err);
    rd(R_IRQ_STATUS, data);
    check(data[IRQ_FRAME_DROP], "event in the W1C cycle keeps the flag set");
    apb(1'b1, R_IRQ_STATUS, 32'h1 << IRQ_FRAME_DROP, 4'b0010, data, err);
    rd(R_IRQ_STATUS, data);
    check(data[IRQ_FRAME_DROP], "W1C without the strobe of its byte clears nothing");
    wr(R_IRQ_STATUS, 32'h1 << IRQ_FRAME_DROP);
    rd(R_IRQ_STATUS, data);
    check(!data[IRQ_FRAME_DROP], "plain W1C clears the flag");
    plan += 3;

    // Counters: counts, clear, clear meeting an event, and saturation
    wr(R_COUNTER_CLEAR, 32'h3F);
    ev            = '0;
    ev.frame_done = 1'b1;
    pulse_events(ev, 5);
    rd(R_FRAME_COUNT, data);
    check(data == 5, $sformatf("frame count %0d", data));
    ev           = '0;
    ev.lock_lost = 1'b1;
    pulse_events(ev, 3);
    rd(R_LOSS_COUNT, data);
    check(data == 3, $sformatf("loss count %0d", data));
    hook_events = ev;
    apb(1'b1, R_COUNTER_CLEAR, 32'h8, 4'hF, data, err);
    rd(R_LOSS_COUNT, data);
    check(data == 1, $sformatf("clear meeting an event leaves %0d", data));
    @(negedge clk);
    events.frame_drop = 1'b1;
    repeat (65_540) @(negedge clk);
    events = '0;
    rd(R_DROP_COUNT, data);
    check(data == 32'hFFFF, $sformatf("drop count saturates at 0x%08h", data));
    wr(R_COUNTER_CLEAR, 32'h2);
    rd(R_DROP_COUNT, data);
    check(data == 0, "drop count cleared");
    plan += 5;

    // Boundary-move log: order, read-to-pop, overflow and a push meeting a pop
    wr(R_IRQ_STATUS, 32'hFFFF_FFFF);
    pulse_frame(16'd100, HFS_MOVE_EARLY);
    pulse_frame(16'd101, HFS_MOVE_NONE);
    pulse_frame(16'd102, HFS_MOVE_LATE);
    rd(R_MOVE_LEVEL, data);
    check(data == 2, $sformatf("move log holds %0d", data));
    rd(R_MOVE_LOG, data);
    check(data == (32'h8000_0000 | (32'd1 << 16) | 32'd100), $sformatf("first move 0x%08h", data));
    rd(R_MOVE_LOG, data);
    check(data == (32'h8000_0000 | (32'd2 << 16) | 32'd102), $sformatf("second move 0x%08h", data));
    rd(R_MOVE_LOG, data);
    check(data == 0, "empty log reads invalid");
    for (int m = 0; m < 10; m++) pulse_frame(16'(200 + m), HFS_MOVE_LATE);
    rd(R_IRQ_STATUS, data);
    check(data[IRQ_MOVE_LOST], "overflow raises the lost flag");
    wr(R_IRQ_STATUS, 32'hFFFF_FFFF);
    hook_frame             = 1'b1;
    hook_frame_event       = '0;
    hook_frame_event.frame = 16'd300;
    hook_frame_event.move  = HFS_MOVE_EARLY;
    apb(1'b0, R_MOVE_LOG, '0, 4'h0, data, err);
    check(data == (32'h8000_0000 | (32'd2 << 16) | 32'd202), $sformatf("oldest kept 0x%08h", data));
    rd(R_MOVE_LEVEL, data);
    check(data == 8, "push meeting a pop keeps the log full");
    rd(R_IRQ_STATUS, data);
    check(!data[IRQ_MOVE_LOST], "push meeting a pop loses nothing");
    for (int m = 0; m < 7; m++) begin
      rd(R_MOVE_LOG, data);
      check(data[15:0] == 16'(203 + m), $sformatf("log entry %0d frame %0d", m, data[15:0]));
    end
    rd(R_MOVE_LOG, data);
    check(data[15:0] == 16'd300 && data[17:16] == 2'd1, "pushed entry last");
    plan += 5 + 3 + 7 + 1;

    // CIR snapshot: the head of the boundary after the request, selected antenna only
    wr(R_SNAP_CTRL, 32'h11);
    rd(R_SNAP_STATUS, data);
    check(data[0] && !data[1] && !data[2], "snapshot armed");
    send_taps(16'd20, 1'b1, 3, 9);
    hook_frame             = 1'b1;
    hook_frame_event       = '0;
    hook_frame_event.frame = 16'd21;
    apb(1'b1, R_SNAP_CTRL, 32'h11, 4'hF, data, err);
    rd(R_SNAP_STATUS, data);
    check(data[0] && !data[1], "boundary in the request cycle is not used");
    pulse_frame(16'd22, HFS_MOVE_NONE);
    rd(R_SNAP_STATUS, data);
    check(!data[0] && data[1] && data[31:16] == 16'd22, "capturing frame 22");
    send_taps(16'd21, 1'b1, 4, 5);
    send_taps(16'd22, 1'b0, 4, 6);
    send_taps(16'd22, 1'b1, 10, 7);
    send_taps(16'd22, 1'b1, 10, 8);
    rd(R_SNAP_STATUS, data);
    check(data[2] && !data[1] && data[10:4] == 10 && data[31:16] == 16'd22, $sformatf(
          "snapshot done 0x%08h", data));
    for (int t = 0; t < 12; t++) begin
      logic [31:0] pos;
      logic [31:0] re;
      logic [31:0] im;
      rd(R_SNAP_POS + 16'(4 * t), pos);
      rd(R_SNAP_RE + 16'(4 * t), re);
      rd(R_SNAP_IM + 16'(4 * t), im);
      if (t < 10) begin
        check(
            pos == ((7 + 3 * t - 20) & 32'h7FF) && re == ((7000 + t) & 32'h3FFFF) &&
              im == ((-(539 + t)) & 32'h3FFFF),
            $sformatf("snapshot tap %0d: 0x%08h 0x%08h 0x%08h", t, pos, re, im));
      end else begin
        check(pos == 0 && re == 0 && im == 0, $sformatf("snapshot tap %0d beyond the count", t));
      end
    end
    rd(R_IRQ_STATUS, data);
    check(data[IRQ_SNAP_DONE], "snapshot done flag");
    plan += 5 + 12;

    // A head with more taps than the build keeps fills the snapshot and stops there
    wr(R_SNAP_CTRL, 32'h01);
    pulse_frame(16'd23, HFS_MOVE_NONE);
    send_taps(16'd23, 1'b0, 70, 2);
    rd(R_SNAP_STATUS, data);
    check(data[2] && data[10:4] == 7'(CFG.cir_taps), $sformatf("snapshot of 70 taps 0x%08h", data));
    rd(R_SNAP_RE + 16'(4 * (CFG.cir_taps - 1)), data);
    check(data == ((2000 + CFG.cir_taps - 1) & 32'h3FFFF), "last tap the build keeps");
    rd(R_SNAP_RE + 16'(4 * 63), data);
    check(data == ((CFG.cir_taps == 64) ? 32'(2063) : 32'h0), "tap 63 of the map");
    plan += 3;

    // Status words
    fe_status[0].agc_gain = 12'hABC;
    for (int a = 1; a < CFG.antennas; a++) begin
      fe_status[a].sat_count = 16'h1234;
      fe_status[a].power     = 16'h5678;
    end
    acq_status.state     = HFS_ACQ_CONFIRM;
    acq_status.phase     = 8'h5A;
    acq_status.main_path = -11'sd3;
    acq_status.peak_r2   = 40'hC1_2345_6789;
    trk_status.cfo       = -32'sd12345;
    mer                  = 16'h2222;
    rd(R_FE_GAIN, data);
    check(data == 32'hABC, "antenna 0 gain");
    rd(R_FE_LEVEL + 16'd8, data);
    check(data == ((CFG.antennas > 1) ? 32'h5678_1234 : 32'h0), "antenna 1 level");
    rd(R_ACQ_STATE, data);
    check(data == ((32'h7FD << 16) | (32'h5A << 8) | 32'd5), $sformatf("acq state 0x%08h", data));
    rd(R_ACQ_PEAK_LO, data);
    check(data == 32'h2345_6789, "peak low half");
    acq_status.peak_r2 = 40'h77_0000_0000;
    rd(R_ACQ_PEAK_HI, data);
    check(data == 32'hC1, "peak high half captured by the low read");
    rd(R_TRK_CFO, data);
    check(data == 32'(-32'sd12345), "carrier offset");
    rd(R_MER, data);
    check(data == 32'h2222, "MER");
    plan += 7;

    expected = plan + 2;
  endtask

  // Commit cases for the generator walk and the derived tables
  typedef struct {
    int degree;
    logic [8:0] taps;
    logic [8:0] base;
    int count;
    int pre;
    int post;
    int margin;
    bit by_shift;
    int shifts[$];
    logic [8:0] states[$];
  } walk_case_t;

  walk_case_t cases[$];

  function automatic walk_case_t make_case(input int degree, input logic [8:0] taps,
                                           input logic [8:0] base, input int count);
    walk_case_t c;
    c.degree   = degree;
    c.taps     = taps;
    c.base     = base;
    c.count    = count;
    c.pre      = (degree == 9) ? 217 : 82;
    c.post     = (degree == 9) ? 217 : 83;
    c.margin   = (degree == 9) ? 11 : 20;
    c.by_shift = 1'b1;
    return c;
  endfunction

  // Random shifts, about one in five repeating an earlier one
  function automatic void random_shifts(ref walk_case_t c);
    int L;
    L = (1 << c.degree) - 1;
    c.shifts.delete();
    for (int k = 0; k < c.count; k++) begin
      if (k > 0 && $urandom_range(0, 4) == 0) c.shifts.push_back(c.shifts[$urandom_range(0, k-1)]);
      else c.shifts.push_back($urandom_range(0, L - 1));
    end
  endfunction

  function automatic void random_states(ref walk_case_t c);
    c.by_shift = 1'b0;
    c.states.delete();
    for (int k = 0; k < c.count; k++)
    c.states.push_back(9'($urandom_range(1, (1 << c.degree) - 1)));
  endfunction

  task automatic build_cases();
    walk_case_t c;

    c        = make_case(8, 9'h01D, 9'h001, 1);
    c.shifts = '{0};
    cases.push_back(c);
    c        = make_case(8, 9'h01D, 9'h05A, 4);
    c.shifts = '{0, 10, 20, 30};
    cases.push_back(c);
    c = make_case(8, 9'h02B, 9'h001, 225);
    random_shifts(c);
    cases.push_back(c);
    c = make_case(8, 9'h063, 9'h080, 256);
    for (int k = 0; k < 256; k++) c.shifts.push_back((k * 37) % 255);
    cases.push_back(c);
    c        = make_case(8, 9'h01D, 9'h001, 2);
    c.shifts = '{77, 77};
    cases.push_back(c);
    c = make_case(9, 9'h011, 9'h001, 256);
    random_shifts(c);
    cases.push_back(c);
    c        = make_case(9, 9'h021, 9'h1FF, 8);
    c.shifts = '{0, 64, 128, 192, 256, 320, 384, 448};
    cases.push_back(c);
    // Differences 10, 20, 215 and 10: the ambiguous run wraps from the last entry to the first
    c        = make_case(8, 9'h01D, 9'h001, 4);
    c.shifts = '{0, 10, 30, 245};
    cases.push_back(c);

    // Polynomials that are not primitive
    c = make_case(8, 9'h01B, 9'h001, 4);
    random_states(c);
    cases.push_back(c);
    c = make_case(8, 9'h001, 9'h001, 4);
    random_states(c);
    cases.push_back(c);
    c = make_case(8, 9'h000, 9'h001, 4);
    random_states(c);
    cases.push_back(c);
    c = make_case(9, 9'h001, 9'h001, 4);
    random_states(c);
    cases.push_back(c);

    // Static rules
    c        = make_case(8, 9'h01D, 9'h001, 1);
    c.shifts = '{0};
    c.pre    = 300;
    cases.push_back(c);
    c        = make_case(9, 9'h011, 9'h001, 1);
    c.shifts = '{0};
    c.post   = 218;
    cases.push_back(c);
    c        = make_case(8, 9'h01D, 9'h001, 1);
    c.shifts = '{0};
    c.pre    = 20;
    c.post   = 20;
    c.margin = 41;
    cases.push_back(c);
    c          = make_case(7, 9'h01D, 9'h001, 1);
    c.by_shift = 1'b0;
    c.states   = '{9'h001};
    cases.push_back(c);
    c = make_case(8, 9'h01D, 9'h001, 0);
    cases.push_back(c);
    c = make_case(8, 9'h01D, 9'h001, 257);
    random_shifts(c);
    cases.push_back(c);
    c          = make_case(8, 9'h01D, 9'h001, 3);
    c.by_shift = 1'b0;
    c.states   = '{9'h001, 9'h000, 9'h003};
    cases.push_back(c);
    c          = make_case(8, 9'h01D, 9'h001, 2);
    c.by_shift = 1'b0;
    c.states   = '{9'h001, 9'h100};
    cases.push_back(c);
    c          = make_case(8, 9'h01D, 9'h000, 1);
    c.by_shift = 1'b0;
    c.states   = '{9'h001};
    cases.push_back(c);

    // Random polynomials with a constant term, judged by the testbench walk
    for (int r = 0; r < 24; r++) begin
      int         degree;
      logic [8:0] taps;
      logic [8:0] base;
      degree = (r % 3 == 2) ? 9 : 8;
      taps   = 9'($urandom_range(0, (1 << degree) - 1)) | 9'h001;
      base   = 9'($urandom_range(1, (1 << degree) - 1));
      c      = make_case(degree, taps, base, $urandom_range(1, 256));
      if (is_primitive(taps, degree, base)) random_shifts(c);
      else random_states(c);
      cases.push_back(c);
    end
  endtask

  function automatic logic [8:0] case_state(input walk_case_t c, input int k);
    return c.by_shift ? lfsr_advance(c.base, c.taps, c.degree, c.shifts[k]) : c.states[k];
  endfunction

  // Expected verdict from the static rules and the testbench walk
  function automatic logic [4:0] case_verdict(input walk_case_t c);
    logic err_length;
    logic err_count;
    logic err_entry;
    logic err_poly;
    int   L;
    int   limit;

    L = (1 << c.degree) - 1;
    err_length = !(c.degree == 8 || c.degree == 9) || c.pre > L || c.post > L ||
        c.pre + L + c.post > 945 || c.margin > c.pre + c.post;
    err_count = !err_length && (c.count == 0 || c.count > 256);
    err_entry = 1'b0;
    if (!err_length) begin
      limit = (c.count > 256) ? 256 : c.count;
      if (c.base == 0 || c.base > 9'(L)) err_entry = 1'b1;
      for (int k = 0; k < limit; k++) begin
        if (case_state(c, k) == 0 || case_state(c, k) > 9'(L)) err_entry = 1'b1;
      end
    end
    err_poly = !(err_length || err_count || err_entry) && !is_primitive(c.taps, c.degree, c.base);
    return {
      err_count, err_entry, err_poly, err_length, err_length | err_count | err_entry | err_poly
    };
  endfunction

  task automatic run_tables();
    int          fd_commits;
    int          fd_entries;
    int          fd_slip;
    int          plan;
    int          cycles;
    int          L;
    int          limit;
    logic [31:0] status;
    logic [31:0] table_status;
    logic [ 4:0] verdict;
    int          want_cycles;

    plan = 0;
    void'($urandom(32'd2718));
    build_cases();
    fd_commits = $fopen("commits.txt", "w");
    fd_entries = $fopen("entries.txt", "w");
    fd_slip    = $fopen("slip.txt", "w");
    $fdisplay(
        fd_commits,
        "# case degree taps base count pre post margin rejected err_length err_poly err_entry err_count no_unique amb_run");
    $fdisplay(fd_entries, "# case index state shift");
    $fdisplay(fd_slip, "# case diff hit ambiguous index");
    set_locked(1'b0);

    foreach (cases[n]) begin
      walk_case_t c;
      c     = cases[n];
      L     = (1 << c.degree) - 1;
      limit = (c.count > 256) ? 256 : c.count;
      program_mode(c.degree, c.pre, c.post, c.taps, c.base, c.count, c.margin);
      for (int k = 0; k < limit; k++) wr(R_STAGE + 16'(4 * k), 32'(case_state(c, k)));
      busy_seen = 1'b0;
      commit_and_time(cycles);
      read_status(status);
      rd(R_TABLE_STATUS, table_status);
      verdict = case_verdict(c);

      check(status[CS_REJECTED] == verdict[0], $sformatf(
            "case %0d rejected %0d, expected %0d", n, status[CS_REJECTED], verdict[0]));
      check(
          {status[CS_ERR_COUNT], status[CS_ERR_ENTRY], status[CS_ERR_POLY], status[CS_ERR_LENGTH]}
            == verdict[4:1],
          $sformatf("case %0d cause bits 0x%08h, expected %b", n, status, verdict[4:1]));
      if (verdict[4] || verdict[3] || verdict[1]) want_cycles = 1;
      else if (verdict[2]) want_cycles = 2 + L;
      else want_cycles = L + c.count + 262;
      check(cycles == want_cycles, $sformatf(
            "case %0d busy %0d cycles, expected %0d", n, cycles, want_cycles));
      plan += 3;

      $fdisplay(fd_commits, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", n,
                c.degree, c.taps, c.base, c.count, c.pre, c.post, c.margin, status[CS_REJECTED],
                status[CS_ERR_LENGTH], status[CS_ERR_POLY], status[CS_ERR_ENTRY],
                status[CS_ERR_COUNT], status[CS_REJECTED] ? -1 : int'(table_status[16]),
                status[CS_REJECTED] ? -1 : int'(table_status[8:0]));

      for (int k = 0; k < limit; k++) begin
        int shift;
        read_entry(k);
        shift = status[CS_REJECTED] ? -1 : int'(tbl_acq_rsp.shift);
        $fdisplay(fd_entries, "%0d %0d %0d %0d", n, k, case_state(c, k), shift);
      end

      if (!verdict[0]) begin
        // Shifts against the testbench's own steps from the base state
        for (int k = 0; k < c.count; k++) begin
          read_entry(k);
          check(tbl_acq_rsp.state == case_state(c, k) && tbl_acq_rsp.shift == 9'(c.shifts[k]),
                $sformatf(
                "case %0d entry %0d shift %0d, expected %0d", n, k, tbl_acq_rsp.shift, c.shifts[k]
                ));
        end

        // Every successive difference is in the slip map, unique ones pointing at i + 1
        for (int i = 0; i < c.count; i++) begin
          int d;
          d = (c.shifts[(i+1)%c.count] - c.shifts[i] + L) % L;
          read_slip(d);
          check(slip_rsp.hit && (slip_rsp.ambiguous || slip_rsp.index == 8'((i + 1) % c.count)),
                $sformatf(
                "case %0d difference %0d (i %0d): hit %0d ambiguous %0d index %0d",
                n,
                d,
                i,
                slip_rsp.hit,
                slip_rsp.ambiguous,
                slip_rsp.index
                ));
        end
        plan += 2 * c.count;

        for (int d = 0; d < L; d++) begin
          read_slip(d);
          $fdisplay(fd_slip, "%0d %0d %0d %0d %0d", n, d, slip_rsp.hit, slip_rsp.ambiguous,
                    slip_rsp.index);
        end
      end
    end

    $fclose(fd_commits);
    $fclose(fd_entries);
    $fclose(fd_slip);
    $display("%0d commit cases written", cases.size());
    expected = plan + 2;
  endtask

  // Table-page reads during a mode commit: none lengthen the walk, each one in
  // ENTRIES lengthens BUSY by one cycle, and the tables still come out right
  task automatic check_slip(input int shifts[], input string what);
    int count;
    int d;

    count = shifts.size();
    for (int i = 0; i < count; i++) begin
      d = (shifts[(i+1)%count] - shifts[i] + 255) % 255;
      read_slip(d);
      check(slip_rsp.hit && !slip_rsp.ambiguous && slip_rsp.index == 8'((i + 1) % count), $sformatf(
            "%s difference %0d: hit %0d ambiguous %0d index %0d",
            what,
            d,
            slip_rsp.hit,
            slip_rsp.ambiguous,
            slip_rsp.index
            ));
    end
  endtask

  task automatic run_table_reads();
    int         cycles;
    int         wrong;
    int         base;
    int         shifts_a[] = '{0, 17, 100, 200};
    int         shifts_b[] = '{5, 60, 61, 250};
    int         shifts_c[];
    logic [8:0] table_a [];
    logic [8:0] table_b [];
    logic [8:0] table_c [];

    base = 255 + 4 + 262;
    shifted_table(shifts_a, table_a);
    shifted_table(shifts_b, table_b);
    set_locked(1'b0);
    program_mode(8, 82, 83, 9'h01D, 9'h001, 4, 20);
    stage_table(table_a, 4);
    commit_and_time(cycles);
    check(cycles == base, $sformatf("first mode commit busy %0d cycles", cycles));
    check_tables(table_a, shifts_a, "first commit");

    // Reads in the walk
    stage_table(table_b, 4);
    busy_seen = 1'b0;
    wr(R_COMMIT, 32'h1);
    read_active(table_a, 20, wrong);
    while (dut.commit_busy) @(negedge clk);
    cycles = busy_cycles;
    check(wrong == 0, $sformatf("%0d of 20 active reads in the walk differ", wrong));
    check(cycles == base, $sformatf("commit with reads in its walk busy %0d cycles", cycles));
    check_tables(table_b, shifts_b, "reads in the walk");

    // Reads in ENTRIES, from the cycle after the copy
    stage_table(table_a, 4);
    busy_seen = 1'b0;
    wr(R_COMMIT, 32'h1);
    do @(posedge clk); while (!mode_commit);
    read_active(table_a, 10, wrong);
    while (dut.commit_busy) @(negedge clk);
    cycles = busy_cycles;
    check(wrong == 0, $sformatf("%0d of 10 active reads in ENTRIES differ", wrong));
    check(cycles == base + 10, $sformatf(
          "commit with 10 reads in ENTRIES busy %0d cycles, expected %0d", cycles, base + 10));
    check_tables(table_a, shifts_a, "reads in ENTRIES");
    check_slip(shifts_a, "reads in ENTRIES");

    // Reads in RUNS, on a 64-entry table so that RUNS outlasts them
    shifts_c = new[64];
    foreach (shifts_c[k]) shifts_c[k] = 3 * k;
    shifted_table(shifts_c, table_c);
    wr(R_ACQ_PHASE, 32'(64) | (32'(20) << 16));
    stage_table(table_c, 64);
    busy_seen = 1'b0;
    wr(R_COMMIT, 32'h1);
    do @(negedge clk); while (dut.u_commit.state_q != 3'd6);
    read_active(table_c, 10, wrong);
    check(dut.u_commit.state_q == 3'd6, "the ten reads ended inside RUNS");
    while (dut.commit_busy) @(negedge clk);
    cycles = busy_cycles;
    check(wrong == 0, $sformatf("%0d of 10 active reads in RUNS differ", wrong));
    check(cycles == 255 + 64 + 262 + 10, $sformatf(
          "commit with 10 reads in RUNS busy %0d cycles, expected %0d", cycles, 255 + 64 + 262 + 10
          ));
    check_tables(table_c, shifts_c, "reads in RUNS");

    expected = 35 + 3 + 2 * 64;
  endtask

  // Reader-table enables against a consumer model. Each consumer presents an
  // index, holds it, and takes the answer of a request in the next cycle. A
  // read is needed only for a request whose answer differs from the word the
  // port already holds, and no read may happen in a cycle without a request.
  localparam int unsigned READERS = 3;
  localparam int unsigned RD_ACQ = 0;
  localparam int unsigned RD_PNR = 1;
  localparam int unsigned RD_SLIP = 2;

  bit         enables_on = 1'b0;
  bit         request            [READERS];
  bit         needed             [READERS];
  int         reads              [READERS];
  int         requests           [READERS];
  int         needs              [READERS];
  int         unrequested        [READERS];
  int         wrong_answers      [READERS];
  int         answers            [READERS];
  logic [8:0] expect_state       [    256];
  logic [8:0] expect_shift       [    256];
  bit         expect_hit         [    512];
  bit         expect_amb         [    512];
  logic [7:0] expect_index       [    512];
  int         expect_length;
  int         slip_diffs         [      $];
  logic [8:0] pending_entries    [     ];
  int         pending_shifts     [     ];
  bit         pending_set = 1'b0;
  bit         hold_index = 1'b0;
  logic [8:0] hold_value         [READERS];

  function automatic bit reader_read(input int unsigned r);
    unique case (r)
      RD_ACQ:  return dut.u_commit.u_acq_table.en && !dut.u_commit.u_acq_table.we;
      RD_PNR:  return dut.u_commit.u_pnr_table.en && !dut.u_commit.u_pnr_table.we;
      default: return dut.u_commit.u_slip_index.en && !dut.u_commit.u_slip_index.we;
    endcase
  endfunction

  always @(posedge clk) begin
    if (rst_n && enables_on) begin
      for (int unsigned r = 0; r < READERS; r++) begin
        if (reader_read(r)) begin
          reads[r]++;
          if (!request[r]) unrequested[r]++;
        end
        if (request[r]) requests[r]++;
        if (needed[r]) needs[r]++;
      end
    end
  end

  // Expected contents: entries and shifts of the table in force, and the slip
  // map built from its successive differences
  task automatic expect_table(input logic [8:0] entries[], input int shifts[]);
    int count;
    int d;

    count         = shifts.size();
    expect_length = 255;
    for (int k = 0; k < 256; k++) begin
      expect_state[k] = (k < count) ? entries[k] : 9'h000;
      expect_shift[k] = (k < count) ? 9'(shifts[k]) : 9'h000;
    end
    for (int k = 0; k < 512; k++) begin
      expect_hit[k]   = 1'b0;
      expect_amb[k]   = 1'b0;
      expect_index[k] = '0;
    end
    slip_diffs.delete();
    for (int i = 0; i < count; i++) begin
      d = (shifts[(i+1)%count] - shifts[i] + expect_length) % expect_length;
      slip_diffs.push_back(d);
      if (expect_hit[d]) begin
        expect_amb[d] = 1'b1;
      end else begin
        expect_hit[d]   = 1'b1;
        expect_index[d] = 8'((i + 1) % count);
      end
    end
  endtask

  // Consumers: a request in about one cycle of four, half of them repeating
  // the index already held, and a request on every port when it may ask
  // again after a rebuild. Answers are compared in every cycle that follows a
  // cycle with valid tables, requested or not.
  task automatic run_consumers(input int cycles);
    logic [8:0] index      [READERS];
    logic [8:0] held       [READERS];
    bit         held_ok    [READERS];
    bit         ready      [READERS];
    bit         was_ready  [READERS];
    bit         was_valid;
    bit         valid;
    bit         ever_valid;
    bit         answered;
    bit         ok;

    foreach (index[r]) begin
      index[r]     = r == RD_ACQ ? tbl_acq_rd.index : r == RD_PNR ? tbl_pnr_rd.index : slip_rd.diff;
      held_ok[r]   = 1'b0;
      was_ready[r] = 1'b0;
    end
    was_valid  = 1'b0;
    ever_valid = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      valid      = dut.u_commit.status.tables_valid;
      ever_valid = ever_valid || valid;
      if (valid && !was_valid && pending_set) begin
        expect_table(pending_entries, pending_shifts);
        pending_set = 1'b0;
      end

      // Answers to the previous cycle's index
      if (was_valid) begin
        for (int unsigned r = 0; r < READERS; r++) begin
          answers[r]++;
          unique case (r)
            RD_ACQ:
            ok = tbl_acq_rsp.state == expect_state[index[r]] &&
                tbl_acq_rsp.shift == expect_shift[index[r]];
            RD_PNR:
            ok = tbl_pnr_rsp.state == expect_state[index[r]] &&
                tbl_pnr_rsp.shift == expect_shift[index[r]];
            default: begin
              answered = index[r] < 9'(expect_length);
              ok = slip_rsp.hit == (answered && expect_hit[index[r]]) &&
                  slip_rsp.ambiguous == (answered && expect_amb[index[r]]) &&
                  slip_rsp.index == ((answered && expect_hit[index[r]]) ? expect_index[index[r]] : '0);
            end
          endcase
          if (!ok) begin
            wrong_answers[r]++;
            if (wrong_answers[r] <= 5) begin
              $display("reader %0d index %0d: answer differs at cycle %0d", r, index[r], cycle);
            end
          end
        end
      end

      // New requests. A phase-table consumer may ask from the first fill on,
      // except while the refill writes its RAM, and asks again once the
      // refill has stopped. The slip consumer asks while the tables are valid.
      ready[RD_ACQ]  = ever_valid && !dut.u_commit.u_acq_table.we;
      ready[RD_PNR]  = ever_valid && !dut.u_commit.u_pnr_table.we;
      ready[RD_SLIP] = valid;
      for (int unsigned r = 0; r < READERS; r++) begin
        request[r] = ready[r] && (!was_ready[r] || $urandom_range(0, 3) == 0);
        if (request[r] && hold_index) begin
          index[r] = hold_value[r];
        end else if (request[r] && $urandom_range(0, 1) == 0) begin
          index[r] = (r == RD_SLIP) ? 9'($urandom_range(0, 511)) : 9'($urandom_range(0, 7));
          if (r == RD_SLIP && $urandom_range(0, 1) == 0) begin
            index[r] = 9'(slip_diffs[$urandom_range(0, slip_diffs.size()-1)]);
          end
        end
        if (!ready[r]) held_ok[r] = 1'b0;
        answered  = (r != RD_SLIP) || (index[r] < 9'(expect_length) && expect_hit[index[r]]);
        needed[r] = request[r] && answered && (!held_ok[r] || held[r] != index[r]);
        if (needed[r]) begin
          held[r]    = index[r];
          held_ok[r] = 1'b1;
        end
        was_ready[r] = ready[r];
      end
      tbl_acq_rd.index = 8'(index[RD_ACQ]);
      tbl_pnr_rd.index = 8'(index[RD_PNR]);
      slip_rd.diff     = index[RD_SLIP];
      was_valid        = valid;
    end
    @(negedge clk);
    foreach (request[r]) begin
      request[r] = 1'b0;
      needed[r]  = 1'b0;
    end
  endtask

  task automatic commit_table(input logic [8:0] entries[], input int shifts[]);
    logic [31:0] status;
    int          cycles;

    stage_table(entries, entries.size());
    pending_entries = entries;
    pending_shifts  = shifts;
    pending_set     = 1'b1;
    commit_and_time(cycles);
    read_status(status);
    check(status[CS_VALID] && !status[CS_REJECTED], $sformatf(
          "table commit for the enable check, status 0x%08h", status));
  endtask

  task automatic run_table_enables();
    int         shifts_a[] = '{0, 17, 100, 200};
    int         shifts_b[] = '{0, 10, 20, 30, 47};
    logic [8:0] table_a [];
    logic [8:0] table_b [];

    shifted_table(shifts_a, table_a);
    shifted_table(shifts_b, table_b);
    set_locked(1'b0);
    program_mode(8, 82, 83, 9'h01D, 9'h001, 4, 20);
    enables_on = 1'b1;
    fork
      run_consumers(9000);
      begin
        wait_cycles(200);
        commit_table(table_a, shifts_a);
        wait_cycles(3000);

        // The second commit finds every port on an index it has already read,
        // and difference 17 hits in both tables
        hold_value[RD_ACQ]  = 9'd1;
        hold_value[RD_PNR]  = 9'd2;
        hold_value[RD_SLIP] = 9'd17;
        hold_index          = 1'b1;
        wr(R_ACQ_PHASE, 32'(5) | (32'(20) << 16));
        commit_table(table_b, shifts_b);
        wait_cycles(200);
        hold_index = 1'b0;
      end
    join
    enables_on = 1'b0;

    for (int unsigned r = 0; r < READERS; r++) begin
      $display("reader %0d: %0d requests, %0d needed a read, %0d reads, %0d answers compared", r,
               requests[r], needs[r], reads[r], answers[r]);
      check(reads[r] > 0 && answers[r] > 1000, $sformatf("reader %0d was exercised", r));
      check(unrequested[r] == 0, $sformatf(
            "reader %0d: %0d reads in cycles without a request", r, unrequested[r]));
      check(reads[r] == needs[r], $sformatf(
            "reader %0d: %0d reads for %0d requests that needed one", r, reads[r], needs[r]));
      check(wrong_answers[r] == 0, $sformatf(
            "reader %0d: %0d of %0d answers wrong", r, wrong_answers[r], answers[r]));
    end
    expected = 4 + 4 * READERS;
  endtask

  // Reset values after a core reset that follows traffic, a finished mode commit
  // and a commit cut off in its walk. Status inputs are returned to zero first,
  // as their own units would be after the same reset.
  task automatic read_all_against_reset(input string when);
    logic [31:0] data;
    logic        err;
    int          wrong;

    wrong = 0;
    foreach (rows[i]) begin
      apb(1'b0, rows[i].addr, '0, 4'h0, data, err);
      if (err || data != rows[i].reset) begin
        wrong++;
        if (wrong <= 10) begin
          $display("%s: %s at 0x%04h reads 0x%08h err %0d, reset value 0x%08h", when, rows[i].name,
                   rows[i].addr, data, err, rows[i].reset);
        end
      end
    end
    check(wrong == 0, $sformatf(
          "%s: %0d of %0d registers differ from their reset value", when, wrong, rows.size()));
  endtask

  task automatic quiet_inputs();
    fe_status  = '0;
    acq_status = '0;
    trk_status = '0;
    mer        = '0;
    events     = '0;
  endtask

  task automatic run_reset();
    logic [31:0] data;
    logic [31:0] status;
    logic        err;
    int          changed;
    int          writable;
    int          shifts   [] = '{0, 17, 100, 200};
    logic [ 8:0] entries  [];

    load_table();
    reset_dut();
    read_all_against_reset("first reset");

    // Every writable field to the complement of its reset value
    writable = 0;
    foreach (rows[i]) begin
      if (rows[i].rw != 0) begin
        apb(1'b1, rows[i].addr, ~rows[i].reset, 4'hF, data, err);
        writable++;
      end
    end

    // Status inputs, events, move log, captured high halves and a rejected commit
    fe_status  = '1;
    acq_status = '1;
    trk_status = '1;
    mer        = '1;
    pulse_events('1, 3);
    pulse_frame(16'h1234, HFS_MOVE_EARLY);
    pulse_frame(16'h1235, HFS_MOVE_LATE);
    rd(R_ACQ_PEAK_LO, data);
    wr(R_COMMIT, 32'h1);
    wait_idle(status);
    check(status[CS_REJECTED], "commit of the complemented set is rejected");

    changed = 0;
    foreach (rows[i]) begin
      apb(1'b0, rows[i].addr, '0, 4'h0, data, err);
      if (data != rows[i].reset) changed++;
    end
    check(changed > writable, $sformatf(
          "%0d registers differ from reset before it, %0d of them writable", changed, writable));
    quiet_inputs();
    reset_dut();
    read_all_against_reset("reset after traffic");

    // A finished mode commit leaves bank 1 active and both pages filled
    shifted_table(shifts, entries);
    set_locked(1'b0);
    program_mode(8, 82, 83, 9'h01D, 9'h001, 4, 20);
    stage_table(entries, 4);
    wr(R_COMMIT, 32'h1);
    wait_idle(status);
    check(status[CS_VALID] && status[CS_BANK] && !status[CS_REJECTED], $sformatf(
          "mode commit before the reset, status 0x%08h", status));
    rd(R_ACTIVE + 16'h4, data);
    check(data == 32'(entries[1]), $sformatf("active entry 1 reads 0x%03h", data));
    quiet_inputs();
    reset_dut();
    read_all_against_reset("reset after a mode commit");

    // A reset in the generator walk of the next mode commit
    program_mode(8, 82, 83, 9'h01D, 9'h001, 4, 20);
    stage_table(entries, 4);
    wr(R_COMMIT, 32'h1);
    wait_cycles(40);
    check(dut.commit_busy, "commit still walking when the reset comes");
    quiet_inputs();
    reset_dut();
    read_all_against_reset("reset in a commit walk");

    expected = 11;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "map";
    $display("hfs_regs_tb test %s", test_name);
    // The map and reset scenarios drive their own first reset
    if (test_name != "map" && test_name != "reset") reset_dut();
    case (test_name)
      "map": run_map();
      "commit": run_commit();
      "irq": run_irq();
      "tables": run_tables();
      "reset": run_reset();
      "table_reads": run_table_reads();
      "table_enables": run_table_enables();
      default: $display("RESULT: FAIL unknown test %s", test_name);
    endcase
    finish();
  end

endmodule
