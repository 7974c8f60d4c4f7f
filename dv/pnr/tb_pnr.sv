// PN removal testbench: a generated frame through a static channel with a pre-echo
`include "hfs_tb_check_pkg.svh"

module tb_pnr;
  import hfs_pkg::*;
  import hfs_tb_check_pkg::*;

  parameter int TAPS = 64;
  parameter int DEGREE = 8;
  // Every tap of both heads nonzero, to measure the longest job
  parameter bit FULL = 1'b0;

  localparam hfs_cfg_t CFG = '{antennas: 2, cir_taps: TAPS};
  localparam int L = (1 << DEGREE) - 1;
  localparam int PRE = (DEGREE == 8) ? 82 : 217;
  localparam int POST = (DEGREE == 8) ? 83 : 217;
  localparam int G = PRE + L + POST;
  localparam int N = BODY_LEN;
  localparam int PATHS = 3;
  localparam int JOBS = FULL ? 2 : 6;
  parameter int MARGIN = 20;
  // An echo inside the guard but past L - m
  parameter int FAR_DELAY = (DEGREE == 8) ? 300 : 800;
  // The unit gets the channel taps times this gain. A gain far from 1 makes the subtraction
  // overshoot, so the results land on both rails of the 16-bit output.
  parameter int TAP_GAIN = 1;
  localparam real PI = 3.14159265358979;
  localparam real AMPLITUDE = 2000.0;
  localparam int BUDGET = (DEGREE == 8) ? 16000 : 33000;
  localparam int WATCHDOG = 200000;
  localparam logic [PN_MAX_DEG-1:0] PN_TAPS = (DEGREE == 8) ? 9'h01d : 9'h011;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  hfs_acq_cfg_t              cfg;
  logic                      req_valid;
  logic                      req_ready;
  hfs_pnr_req_t              req;
  logic                      rsp_valid;
  hfs_pnr_rsp_t              rsp;
  hfs_mem_req_t              mem;
  logic         [MEM_DW-1:0] mem_rdata;
  logic                      tap_rd_valid;
  hfs_tap_rd_t               tap_rd;
  hfs_tap_t                  tap_rd_data;
  hfs_tbl_rd_t               tbl_rd;
  hfs_tbl_rsp_t              tbl_rsp;
  logic                      busy;

  hfs_pnr #(
      .CFG(CFG)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .req_valid   (req_valid),
      .req_ready   (req_ready),
      .req         (req),
      .rsp_valid   (rsp_valid),
      .rsp         (rsp),
      .mem         (mem),
      .mem_rdata   (mem_rdata),
      .tap_rd_valid(tap_rd_valid),
      .tap_rd      (tap_rd),
      .tap_rd_data (tap_rd_data),
      .tbl_rd      (tbl_rd),
      .tbl_rsp     (tbl_rsp),
      .busy        (busy)
  );

  // Frame store with the registered job port: data two cycles after the request
  logic [MEM_DW-1:0] store      [STORE_ROWS];
  logic [MEM_DW-1:0] read_stage;
  int                accesses;

  always @(posedge clk) begin
    if (mem.en) begin
      accesses++;
      if (mem.we) store[mem.addr] <= mem.wdata;
      else read_stage <= store[mem.addr];
    end
    mem_rdata <= read_stage;
  end

  // Tap store: head k and head k+1, two cycles of latency
  hfs_tap_t taps      [2][TAPS];
  hfs_tap_t tap_stage;

  always @(posedge clk) begin
    tap_stage   <= tap_rd_valid ? taps[tap_rd.next][tap_rd.index] : 'x;
    tap_rd_data <= tap_stage;
  end

  // Phase table: four entries of our own
  logic         [PN_MAX_DEG-1:0] table_state[           4] = '{9'h001, 9'h0a5, 9'h13c, 9'h077};

  // The table answers TBL_RD_LAT cycles after the index, as the register file does
  hfs_tbl_rsp_t                  tbl_answer [TBL_RD_LAT+1];

  always_comb begin
    tbl_answer[0].state = table_state[tbl_rd.index[1:0]] & PN_MAX_DEG'((1 << DEGREE) - 1);
    tbl_answer[0].shift = '0;
  end

  always @(posedge clk) begin
    for (int s = 1; s <= TBL_RD_LAT; s++) tbl_answer[s] <= tbl_answer[s-1];
  end

  assign tbl_rsp = tbl_answer[TBL_RD_LAT];

  // Stimulus helpers
  function automatic int round_int(real value);
    return int'($floor(value + 0.5));
  endfunction

  // Head chips from the generator definition: Fibonacci LFSR, bit 0 sent as +1
  task automatic head_chips(input logic [PN_MAX_DEG-1:0] start, output real chips[G]);
    logic [PN_MAX_DEG-1:0] s;
    s = start;
    for (int i = 0; i < G; i++) begin
      logic f;
      chips[i] = s[0] ? -1.0 : 1.0;
      f        = 1'b0;
      for (int j = 0; j < DEGREE; j++) f ^= PN_TAPS[j] & s[j];
      for (int j = 0; j < DEGREE - 1; j++) s[j] = s[j+1];
      s[DEGREE-1] = f;
    end
  endtask

  int cycle;

  always @(posedge clk) begin
    cycle = cycle + 1;
    if (cycle > WATCHDOG * JOBS) begin
      $display("RESULT: FAIL watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  int fd_job;
  int fd_taps;
  int fd_in;
  int fd_out;

  // A reset in the middle of a job drops it, and the unit takes a request in its first cycle
  int responses;
  int over_budget;

  always @(posedge clk) if (rst_n && rsp_valid) responses++;

  // Response fields hold between completion pulses
  assert property (@(posedge clk) disable iff (!rst_n) !rsp_valid |-> $stable(rsp));

  task automatic reset_mid_job();
    @(negedge clk);
    req_valid = 1'b1;
    do @(posedge clk); while (!req_ready);
    @(negedge clk);
    req_valid = 1'b0;
    do @(negedge clk); while (!(mem.en && mem.we));
    repeat (100) @(negedge clk);
    check(busy, "job in flight before the reset");
    rst_n = 1'b0;
    @(negedge clk);
    check(!busy && !mem.en && !tap_rd_valid && !rsp_valid, "reset drops the job at once");
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    check(req_ready, "request accepted in the first cycle after reset");
  endtask

  // One job: head k, body, head k+1 through the channel, then PN removal
  task automatic run_job(input int job, input real snr_db, input int phase_this,
                         input int phase_next, input bit at_once = 1'b0, input bit edges = 1'b0,
                         input bit far = 1'b0);
    real               chips_this    [         G];
    real               chips_next    [         G];
    real               body_re       [         N];
    real               body_im       [         N];
    real               tx_re         [     G+N+G];
    real               tx_im         [     G+N+G];
    real               gain_re       [     PATHS];
    real               gain_im       [     PATHS];
    int                delay         [     PATHS];
    real               sigma;
    real               err;
    real               ref_power;
    int                cycles;
    int                untouched_bad;
    int                reach;
    logic [MEM_DW-1:0] beyond        [STORE_ROWS];

    // The edges case puts paths at both ends of the lag range
    if (edges) delay = '{-MARGIN, 0, L - MARGIN - 1};
    else if (far) delay = '{-6, 0, FAR_DELAY};
    else delay = '{-6, 0, 25};
    reach = L;
    for (int p = 0; p < PATHS; p++) if (MARGIN + delay[p] > reach) reach = MARGIN + delay[p];
    if (reach > STORE_ROWS - N) reach = STORE_ROWS - N;
    for (int p = 0; p < PATHS; p++) begin
      real magnitude;
      real angle;
      magnitude  = (p == 1) ? 1.0 : (p == 0) ? 0.5 : 0.3;
      angle      = 2.0 * PI * uniform();
      gain_re[p] = magnitude * $cos(angle);
      gain_im[p] = magnitude * $sin(angle);
    end
    head_chips(table_state[phase_this] & PN_MAX_DEG'((1 << DEGREE) - 1), chips_this);
    head_chips(table_state[phase_next] & PN_MAX_DEG'((1 << DEGREE) - 1), chips_next);

    // Transmitted symbols from t0_k: head k, body, head k+1
    for (int i = 0; i < G; i++) begin
      tx_re[i]     = AMPLITUDE * chips_this[i];
      tx_im[i]     = 0.0;
      tx_re[G+N+i] = AMPLITUDE * chips_next[i];
      tx_im[G+N+i] = 0.0;
    end
    for (int n = 0; n < N; n++) begin
      body_re[n] = AMPLITUDE / $sqrt(42.0) * real'(2 * int'($urandom_range(7, 0)) - 7);
      body_im[n] = AMPLITUDE / $sqrt(42.0) * real'(2 * int'($urandom_range(7, 0)) - 7);
      tx_re[G+n] = body_re[n];
      tx_im[G+n] = body_im[n];
    end

    // Received store rows, row r = symbol G - m + r after t0_k
    sigma = (snr_db > 90.0) ? 0.0 : AMPLITUDE * $sqrt(0.5 / (10.0 ** (snr_db / 10.0)));
    for (int r = 0; r < STORE_ROWS; r++) begin
      real yr;
      real yi;
      yr = sigma * gauss();
      yi = sigma * gauss();
      for (int p = 0; p < PATHS; p++) begin
        int t;
        t = G - MARGIN + r - delay[p];
        if (t >= 0 && t < G + N + G) begin
          yr += gain_re[p] * tx_re[t] - gain_im[p] * tx_im[t];
          yi += gain_re[p] * tx_im[t] + gain_im[p] * tx_re[t];
        end
      end
      if (yr > 32767.0) yr = 32767.0;
      if (yr < -32768.0) yr = -32768.0;
      if (yi > 32767.0) yi = 32767.0;
      if (yi < -32768.0) yi = -32768.0;
      store[r]  = {16'(round_int(yi)), 16'(round_int(yr))};
      beyond[r] = store[r];
    end

    // Taps in Q15.2 of the sample unit, the same channel for both heads
    for (int h = 0; h < 2; h++) begin
      for (int t = 0; t < TAPS; t++) begin
        taps[h][t] = '0;
        if (t < PATHS) begin
          taps[h][t].pos      = LAG_W'(delay[t]);
          taps[h][t].value.re = CIR_W'(TAP_GAIN * round_int(4.0 * AMPLITUDE * gain_re[t]));
          taps[h][t].value.im = CIR_W'(TAP_GAIN * round_int(4.0 * AMPLITUDE * gain_im[t]));
        end else if (FULL) begin
          // One-LSB taps that the channel does not hold, on lags of their own
          taps[h][t].pos      = LAG_W'(26 + t);
          taps[h][t].value.re = (t % 2 == 0) ? CIR_W'(1) : -CIR_W'(1);
        end
        $fdisplay(fd_taps, "%0d %0d %0d %0d %0d %0d", job, h, t, int'(taps[h][t].pos),
                  int'(taps[h][t].value.re), int'(taps[h][t].value.im));
      end
    end
    $fdisplay(fd_job, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", job, 200 + job, job % 2,
              DEGREE, PRE, POST, MARGIN, int'(PN_TAPS), int'(tbl_rsp_state(phase_this)),
              int'(tbl_rsp_state(phase_next)), TAPS);
    for (int r = 0; r < STORE_ROWS; r++) begin
      hfs_cplx_t word;
      word = hfs_cplx_t'(store[r]);
      $fdisplay(fd_in, "%0d %0d %0d %0d", job, r, int'(word.re), int'(word.im));
    end

    // Run
    cfg               = '0;
    cfg.pn_taps       = PN_TAPS;
    req.frame         = FRAME_IDX_W'(200 + job);
    req.antenna       = 1'(job % 2);
    req.mode.degree   = PN_DEG_W'(DEGREE);
    req.mode.pre_len  = AMBLE_W'(PRE);
    req.mode.post_len = AMBLE_W'(POST);
    req.phase_this    = PHASE_IDX_W'(phase_this);
    req.phase_next    = PHASE_IDX_W'(phase_next);
    req.margin        = MARGIN_W'(MARGIN);
    accesses          = 0;
    if (!at_once) @(negedge clk);
    req_valid = 1'b1;
    do @(posedge clk); while (!req_ready);
    @(negedge clk);
    req_valid = 1'b0;
    cycles    = 0;
    while (!rsp_valid) begin
      @(posedge clk);
      cycles++;
    end
    @(posedge clk);
    check(rsp.frame == FRAME_IDX_W'(200 + job) && rsp.antenna == 1'(job % 2),
          "response carries the job's frame and antenna");
    check(cycles <= BUDGET, $sformatf("job took %0d cycles against %0d", cycles, BUDGET));
    if (cycles > BUDGET) over_budget++;

    for (int r = 0; r < STORE_ROWS; r++) begin
      hfs_cplx_t word;
      word = hfs_cplx_t'(store[r]);
      $fdisplay(fd_out, "%0d %0d %0d %0d", job, r, int'(word.re), int'(word.im));
    end
    untouched_bad = 0;
    for (int r = N + reach; r < STORE_ROWS; r++) if (store[r] !== beyond[r]) untouched_bad++;
    check(untouched_bad == 0, $sformatf("rows past 3780 + %0d untouched", reach));

    // The body must now be the cyclic convolution of the sent body with the channel
    err       = 0.0;
    ref_power = 0.0;
    for (int n = 0; n < N; n++) begin
      real       cr;
      real       ci;
      hfs_cplx_t word;
      cr = 0.0;
      ci = 0.0;
      for (int p = 0; p < PATHS; p++) begin
        int t;
        t = ((n - delay[p]) % N + N) % N;
        cr += gain_re[p] * body_re[t] - gain_im[p] * body_im[t];
        ci += gain_re[p] * body_im[t] + gain_im[p] * body_re[t];
      end
      word = hfs_cplx_t'(store[MARGIN+n]);
      err += (real'(word.re) - cr) ** 2 + (real'(word.im) - ci) ** 2;
      ref_power += cr * cr + ci * ci;
    end
    $display(
        "job %0d: %0d cycles, %0d store accesses, body against the cyclic convolution %.1f dB (SNR %.0f dB)",
        job, cycles, accesses, 10.0 * $log10(ref_power / err), snr_db);
    if (TAP_GAIN != 1) begin
      int high;
      int low;
      high = 0;
      low  = 0;
      for (int r = 0; r < N + reach; r++) begin
        hfs_cplx_t word;
        word = hfs_cplx_t'(store[r]);
        if (word.re == 16'sh7fff || word.im == 16'sh7fff) high++;
        if (word.re == 16'sh8000 || word.im == 16'sh8000) low++;
      end
      check(high > 0 && low > 0, $sformatf("results on both rails (%0d high, %0d low)", high, low));
    end else if (FULL) begin
      // The one-LSB taps leave about 57 dB of error of their own
      check(10.0 * $log10(ref_power / err) > 50.0, "body with the extra taps cyclic to 50 dB");
    end else if (snr_db > 90.0) begin
      check(10.0 * $log10(ref_power / err) > 60.0, "noise-free body cyclic to 60 dB");
    end else begin
      check(10.0 * $log10(ref_power / err) > snr_db - 2.0,
            "noisy body cyclic to within 2 dB of the SNR");
    end
  endtask

  function automatic logic [PN_MAX_DEG-1:0] tbl_rsp_state(int index);
    return table_state[index] & PN_MAX_DEG'((1 << DEGREE) - 1);
  endfunction

  initial begin
    void'($urandom(DEGREE * 7 + TAPS));
    fd_job  = $fopen("pnr_job.txt", "w");
    fd_taps = $fopen("pnr_taps.txt", "w");
    fd_in   = $fopen("pnr_store_in.txt", "w");
    fd_out  = $fopen("pnr_store_out.txt", "w");
    $fdisplay(fd_job,
              "# seq frame antenna degree pre post margin pn_taps state_this state_next cir_taps");
    $fdisplay(fd_taps, "# seq next index pos re im");
    $fdisplay(fd_in, "# seq row re im");
    $fdisplay(fd_out, "# seq row re im");
    responses = 0;
    cycle     = 0;
    req_valid = 1'b0;
    req       = '0;
    cfg       = '0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    if (FULL) begin
      run_job(0, 100.0, 0, 1);
      run_job(1, 100.0, 2, 0, 1'b0, 1'b0, 1'b1);
    end else begin
      run_job(0, 100.0, 0, 1);
      run_job(1, 25.0, 1, 2);
      run_job(2, 100.0, 3, 0);
      reset_mid_job();
      run_job(3, 100.0, 2, 3, 1'b1);
      run_job(4, 100.0, 1, 3, 1'b0, 1'b1);
      run_job(5, 100.0, 2, 0, 1'b0, 1'b0, 1'b1);
    end
    check(responses == JOBS, "one response per completed job, none for the dropped one");

    $fclose(fd_job);
    $fclose(fd_taps);
    $fclose(fd_in);
    $fclose(fd_out);
    // The cycle budget gets a verdict of its own, so a known overrun does not hide other checks
    if (failures == over_budget && checks == JOBS * 4 + (FULL ? 1 : 4)) begin
      $display("RESULT: PASS %0d checks", checks - over_budget);
    end else begin
      $display("RESULT: FAIL %0d of %0d checks failed", failures - over_budget, checks);
    end
    $display("RESULT: %s job_cycles", (over_budget == 0) ? "PASS" : "FAIL");
    $finish;
  end

endmodule
