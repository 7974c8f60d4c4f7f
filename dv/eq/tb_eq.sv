// Equalizer testbench: generated carriers through a static channel with AWGN
`include "hfs_tb_pkg.svh"

module tb_eq;
  import hfs_pkg::*;
  import hfs_tb_pkg::*;

  parameter int ANTENNAS = 1;
  parameter int JOBS = 9;
  localparam int SCALE_JOBS = 4;

  localparam hfs_cfg_t CFG = '{antennas: ANTENNAS, cir_taps: (ANTENNAS == 2) ? 64 : 32};
  localparam int N = BODY_LEN;
  localparam real AMPLITUDE = 4096.0;
  localparam int WATCHDOG = 200000;

  // Bit-true equalizer of the model: expected words and CSI of one job, and the response MER
  // as the return value, or -1 when the arrays do not fit
  import "DPI-C" function int hfs_dpi_eq_job(
    input  int constellation,
    input  int grid_step,
    input  int csi_scale,
    input  int exponent_y   [],
    input  int exponent_h   [],
    input  int noise_var    [],
    input  int y_word       [][],
    input  int h_word       [][],
    output int out_i        [],
    output int out_q        [],
    output int out_csi      []
  );

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  hfs_eq_cfg_t                               cfg;
  logic                                      req_valid;
  logic                                      req_ready;
  hfs_eq_req_t                               req;
  hfs_eq_ant_t   [ ANTENNAS-1:0]             ant;
  logic                                      rsp_valid;
  hfs_eq_rsp_t                               rsp;
  hfs_mem_req_t  [ ANTENNAS-1:0]             y_mem;
  logic          [ ANTENNAS-1:0][MEM_DW-1:0] y_rdata;
  hfs_mem_req_t  [ ANTENNAS-1:0]             h_mem;
  logic          [ ANTENNAS-1:0][MEM_DW-1:0] h_rdata;
  logic                                      out_valid;
  logic          [CARRIER_W-1:0]             out_addr;
  hfs_out_word_t                             out_word;
  logic                                      busy;

  hfs_eq #(
      .CFG(CFG)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req      (req),
      .ant      (ant),
      .rsp_valid(rsp_valid),
      .rsp      (rsp),
      .y_mem    (y_mem),
      .y_rdata  (y_rdata),
      .h_mem    (h_mem),
      .h_rdata  (h_rdata),
      .out_valid(out_valid),
      .out_addr (out_addr),
      .out_word (out_word),
      .busy     (busy)
  );

  // Transform buffers with the job port latency
  logic [  MEM_DW-1:0]             y_buffer[ANTENNAS][N];
  logic [  MEM_DW-1:0]             h_buffer[ANTENNAS][N];
  logic [ANTENNAS-1:0][MEM_DW-1:0] y_stage;
  logic [ANTENNAS-1:0][MEM_DW-1:0] h_stage;

  always_ff @(posedge clk) begin
    for (int a = 0; a < ANTENNAS; a++) begin
      y_stage[a] <= y_mem[a].en ? y_buffer[a][y_mem[a].addr] : 'x;
      h_stage[a] <= h_mem[a].en ? h_buffer[a][h_mem[a].addr] : 'x;
    end
    y_rdata <= y_stage;
    h_rdata <= h_stage;
  end

  // Stimulus helpers
  function automatic real uniform();
    return (real'($urandom) + 0.5) / 4294967296.0;
  endfunction

  function automatic real gauss();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * PI * uniform());
  endfunction

  // Constellations: 0 4QAM, 1 16QAM, 2 64QAM, 3 32QAM cross
  int constellation;
  localparam int TOP_LEVEL[4] = '{1, 3, 7, 5};
  localparam real MEAN_POWER[4] = '{2.0, 10.0, 42.0, 20.0};

  task automatic qam_point(output int i, output int q);
    int top;
    top = TOP_LEVEL[constellation];
    do begin
      i = 2 * int'($urandom_range(top, 0)) - top;
      q = 2 * int'($urandom_range(top, 0)) - top;
    end while (constellation == 3 && (i == 5 || i == -5) && (q == 5 || q == -5));
  endtask

  function automatic int exponent_for(real peak);
    int e;
    e = -20;
    while (peak / (2.0 ** e) >= 32767.0) e++;
    return e;
  endfunction

  function automatic int quantize(real value, int e);
    real scaled;
    scaled = value / (2.0 ** e);
    return int'($floor(scaled + 0.5));
  endfunction

  // Carrier data of the job in flight
  real u_re       [       N];
  real u_im       [       N];
  real snr_double [       N];
  real x_re_double[       N];
  real x_im_double[       N];
  int  out_i      [       N];
  int  out_q      [       N];
  int  out_csi    [       N];
  int  model_i    [       N];
  int  model_q    [       N];
  int  model_csi  [       N];
  int  model_mer;
  int  ey         [ANTENNAS];
  int  eh         [ANTENNAS];

  function automatic real fabs(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  int out_count;
  int out_run;
  int out_gap_errors;
  int cycle;
  int job_number;
  bit job_open;

  // Output capture, model comparison and the one-carrier-per-cycle rule
  bit recording;
  int responses;

  always @(posedge clk) begin
    cycle = cycle + 1;
    if (rst_n && rsp_valid) responses++;
    if (rst_n && recording && out_valid) begin
      if (!job_open) $fatal(1, "carrier %0d written with no job in flight", int'(out_addr));
      if (int'(out_addr) >= N)
        $fatal(1, "job %0d: carrier index %0d beyond the frame", job_number, int'(out_addr));
      if (int'(out_word.i) != model_i[out_addr] || int'(out_word.q) != model_q[out_addr] ||
          int'(out_word.csi) != model_csi[out_addr]) begin
        $fatal(1, "job %0d carrier %0d: I %0d Q %0d CSI %0d, the model gives %0d %0d %0d",
               job_number, int'(out_addr), int'(out_word.i), int'(out_word.q), int'(out_word.csi),
               model_i[out_addr], model_q[out_addr], model_csi[out_addr]);
      end
      if (int'(out_addr) != out_count) begin
        out_gap_errors++;
      end
      out_i[out_addr]   = int'(out_word.i);
      out_q[out_addr]   = int'(out_word.q);
      out_csi[out_addr] = int'(out_word.csi);
      out_count         = out_count + 1;
      out_run           = out_run + 1;
    end else if (recording) begin
      if (out_run != 0 && out_run != N) begin
        out_gap_errors++;
      end
      out_run = 0;
    end
    if (cycle > WATCHDOG * JOBS) begin
      $display("RESULT: FAIL watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  hfs_tb_tally tally = new();

  // Decision-directed MER of the outputs on the job's grid of step d
  function automatic real mer_directed(real d);
    real err;
    real sig;
    err = 0.0;
    sig = 0.0;
    for (int k = 0; k < N; k++) begin
      real di;
      real dq;
      di = decide(real'(out_i[k]), d);
      dq = decide(real'(out_q[k]), d);
      // Cross 32QAM has no corners: the smaller part moves in
      if (constellation == 3 && fabs(di) == 5.0 * d && fabs(dq) == 5.0 * d) begin
        if (fabs(real'(out_i[k])) >= fabs(real'(out_q[k]))) dq = (dq < 0.0) ? -3.0 * d : 3.0 * d;
        else di = (di < 0.0) ? -3.0 * d : 3.0 * d;
      end
      err += (real'(out_i[k]) - di) ** 2 + (real'(out_q[k]) - dq) ** 2;
      sig += di ** 2 + dq ** 2;
    end
    return 10.0 * $log10(sig / err);
  endfunction

  function automatic real decide(real v, real d);
    real level;
    level = 2.0 * $floor(fabs(v) / (2.0 * d)) + 1.0;
    if (level > real'(TOP_LEVEL[constellation])) level = real'(TOP_LEVEL[constellation]);
    return (v < 0.0) ? -level * d : level * d;
  endfunction

  // A reset in the middle of a job drops it, and the unit takes a request in its first cycle
  task automatic reset_mid_job();
    recording = 1'b0;
    @(negedge clk);
    req_valid = 1'b1;
    do @(posedge clk); while (!req_ready);
    @(negedge clk);
    req_valid = 1'b0;
    repeat (1500) @(negedge clk);
    tally.check(busy && out_valid, "job in flight before the reset");
    rst_n = 1'b0;
    @(negedge clk);
    tally.check(!busy && !out_valid && !rsp_valid, "reset drops the job at once");
    tally.check(rsp.mer == '0, "reset clears the MER of the last job");
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    tally.check(req_ready, "request accepted in the first cycle after reset");
    out_count = 0;
    out_run   = 0;
    recording = 1'b1;
  endtask

  // Request, the model's expectation, then the run and the response
  task automatic issue_job(input int job, input int nv[ANTENNAS], input real grid,
                           input bit at_once, output int wait_cycles);
    int exponent_y[ANTENNAS];
    int exponent_h[ANTENNAS];
    int noise_var [ANTENNAS];
    int y_word    [ANTENNAS] [N];
    int h_word    [ANTENNAS] [N];

    cfg.constellation = 2'(constellation);
    cfg.const_power   = 16'd0;
    cfg.csi_scale     = 8'd32;
    cfg.grid_step     = 16'(int'(grid * 128.0 + 0.5));
    req.frame         = FRAME_IDX_W'(100 + job);
    req.phase         = PHASE_IDX_W'(job);
    for (int a = 0; a < ANTENNAS; a++) begin
      ant[a].exponent_y = EXP_W'(ey[a]);
      ant[a].exponent_h = EXP_W'(eh[a]);
      ant[a].noise_var  = NOISE_W'(nv[a]);
    end

    // The model takes the values on the ports, not the testbench's own copies
    for (int a = 0; a < ANTENNAS; a++) begin
      exponent_y[a] = int'($signed(ant[a].exponent_y));
      exponent_h[a] = int'($signed(ant[a].exponent_h));
      noise_var[a]  = int'(ant[a].noise_var);
      for (int k = 0; k < N; k++) begin
        y_word[a][k] = int'(y_buffer[a][k]);
        h_word[a][k] = int'(h_buffer[a][k]);
      end
    end
    model_mer = hfs_dpi_eq_job(
        int'(cfg.constellation),
        int'(cfg.grid_step),
        int'(cfg.csi_scale),
        exponent_y,
        exponent_h,
        noise_var,
        y_word,
        h_word,
        model_i,
        model_q,
        model_csi
    );
    if (model_mer < 0) $fatal(1, "job %0d: the model refused the job", job);

    // Run
    job_number = job;
    job_open   = 1'b1;
    out_count  = 0;
    if (!at_once) @(negedge clk);
    req_valid = 1'b1;
    do @(posedge clk); while (!req_ready);
    @(negedge clk);
    req_valid   = 1'b0;
    wait_cycles = 0;
    while (!rsp_valid) begin
      @(posedge clk);
      wait_cycles++;
    end
    @(posedge clk);
    job_open = 1'b0;

    tally.check(out_count == N, $sformatf(
                "job %0d wrote %0d carriers, each equal to the model", job, out_count));
    tally.check(rsp.frame == FRAME_IDX_W'(100 + job), "response frame");
    tally.check($signed(rsp.exponent) == -7, "response exponent");
    tally.check(int'(rsp.mer) == model_mer, $sformatf(
                "response MER %0d, the model gives %0d", int'(rsp.mer), model_mer));
  endtask

  // Output shifts of 16 and more: channel words of a few LSBs under received words far
  // above them. A noise variance of 1 leaves the denominator without a unit term. The last
  // job puts the denominator exponent at 0, so the unit term is exactly 1, and keeps its
  // outputs below saturation so that the term shows.
  task automatic run_scale_job(input int job, input int gap, input int noise = 1);
    int noise_var [ANTENNAS];
    int exponent_y[ANTENNAS];
    int exponent_h[ANTENNAS];

    for (int a = 0; a < ANTENNAS; a++) begin
      noise_var[a]  = noise;
      exponent_h[a] = 3 + a;
      exponent_y[a] = exponent_h[a] + gap;
    end
    // The zero numerators take the zero arm of the saturation
    run_random_job(job, 2, noise_var, exponent_y, exponent_h, 1, 97, 5);
  endtask

  // Carriers that reach the saturating arm of the output scaling
  int saturated;

  always @(posedge clk) begin
    if (rst_n && dut.shift_19 >= 16 && !dut.zero_19 &&
        (dut.product_re_19 != '0 || dut.product_im_19 != '0)) begin
      saturated++;
    end
  end

  // Corner jobs: random received words over random channel words at chosen exponents. Every
  // word, CSI and MER is held against the model as usual, and the counters below show that
  // each job reached the case it was written for.
  localparam int CORNER_JOBS = 4;
  int zero_at_large_shift;
  int denominator_clipped;
  int far_antenna_clipped;
  int corner_decisions_i;
  int corner_decisions_q;
  int mer_floor_reads;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.valid[18] && dut.shift_19 >= 16 && !dut.zero_19 && dut.product_re_19 == '0)
        zero_at_large_shift++;
      if (dut.issue && dut.exponent_den_max < -32) denominator_clipped++;
      if (dut.issue && dut.shift_num[ANTENNAS-1] == 6'd63 &&
          dut.shift_den[ANTENNAS-1] == 6'd63) begin
        far_antenna_clipped++;
      end
      if (dut.u_mer.valid_1 && dut.u_mer.kind == 2'd3 &&
          dut.u_mer.index_i_1 == 2'd2 && dut.u_mer.index_q_1 == 2'd2) begin
        if (dut.u_mer.i_wins) corner_decisions_i++;
        else corner_decisions_q++;
      end
      if (dut.u_mer.state == 3'd6 && dut.u_mer.error_sum != '0 &&
          dut.u_mer.signal_log <= dut.u_mer.error_log) begin
        mer_floor_reads++;
      end
    end
  end

  // Random received words over random channel words of channel_bits magnitude, with a zero
  // received word at every carrier k where k % zero_every == zero_first
  task automatic run_random_job(input int job, input int shape, input int noise_var[ANTENNAS],
                                input int exponent_y[ANTENNAS], input int exponent_h[ANTENNAS],
                                input int channel_bits, input int zero_every, input int zero_first);
    int wait_cycles;

    constellation = shape;
    for (int a = 0; a < ANTENNAS; a++) begin
      ey[a] = exponent_y[a];
      eh[a] = exponent_h[a];
      for (int k = 0; k < N; k++) begin
        logic [15:0] yr;
        logic [15:0] yi;
        logic [15:0] hr;
        logic [15:0] hi;
        yr = 16'($urandom);
        yi = 16'($urandom);
        hr = 16'(int'($urandom_range(2 ** (channel_bits + 1), 0)) - 2 ** channel_bits);
        hi = 16'(int'($urandom_range(2 ** (channel_bits + 1), 0)) - 2 ** channel_bits);
        if (zero_every != 0 && k % zero_every == zero_first) begin
          yr = '0;
          yi = '0;
        end
        y_buffer[a][k] = {yi, yr};
        h_buffer[a][k] = {hi, hr};
      end
    end
    issue_job(job, noise_var, $sqrt(real'(N) / MEAN_POWER[constellation]), 1'b0, wait_cycles);
  endtask

  // A frame without noise whose every output lands on a 4QAM grid point: the channel word is
  // 4096 on every carrier and antenna, and the received word the channel times one of the four
  // points, so the MER estimate sees no error at all.
  task automatic run_clean_job(input int job);
    int noise_var   [ANTENNAS];
    int wait_cycles;

    constellation = 0;
    for (int a = 0; a < ANTENNAS; a++) begin
      ey[a]        = 0;
      eh[a]        = 0;
      noise_var[a] = 1;
    end
    for (int k = 0; k < N; k++) begin
      logic [15:0] yr;
      logic [15:0] yi;
      yr = $urandom_range(1, 0) ? 16'sd4096 : -16'sd4096;
      yi = $urandom_range(1, 0) ? 16'sd4096 : -16'sd4096;
      for (int a = 0; a < ANTENNAS; a++) begin
        y_buffer[a][k] = {yi, yr};
        h_buffer[a][k] = {16'sd0, 16'sd4096};
      end
    end
    // A grid of 127.75 / 128 rounds to a grid_step of exactly 128
    issue_job(job, noise_var, 127.75 / 128.0, 1'b0, wait_cycles);
    tally.check(int'(rsp.mer) == 65535, $sformatf("error-free frame reads MER %0d", int'(rsp.mer)));
  endtask

  // One job: build the channel, the carriers and the transforms, run and check
  task automatic run_job(input int job, input real snr_db0, input real snr_db1, input bit multipath,
                         input bit at_once = 1'b0, input int shape = 2, input bit corners = 1'b0);
    real h_re          [ANTENNAS] [N];
    real h_im          [ANTENNAS] [N];
    real y_re          [ANTENNAS] [N];
    real y_im          [ANTENNAS] [N];
    real sigma2        [ANTENNAS];
    real peak_y;
    real peak_h;
    real grid;
    real err_power;
    real sig_power;
    real fx_err;
    real mer_measured;
    real mer_reported;
    int  nv            [ANTENNAS];
    int  taps_pos      [       3];
    real taps_re       [ANTENNAS] [3];
    real taps_im       [ANTENNAS] [3];
    int  order         [       N];
    int  wait_cycles;
    int  bad_monotonic;
    int  bad_csi;

    taps_pos = '{-5, 0, 12};
    for (int a = 0; a < ANTENNAS; a++) begin
      real phase;
      phase         = 2.0 * PI * uniform();
      taps_re[a][1] = AMPLITUDE * $cos(phase);
      taps_im[a][1] = AMPLITUDE * $sin(phase);
      for (int t = 0; t < 3; t += 2) begin
        real gain;
        gain          = multipath ? ((t == 0) ? 0.5 : 0.3) : 0.0;
        phase         = 2.0 * PI * uniform();
        taps_re[a][t] = AMPLITUDE * gain * $cos(phase);
        taps_im[a][t] = AMPLITUDE * gain * $sin(phase);
      end
      sigma2[a] = AMPLITUDE * AMPLITUDE / (10.0 ** (((a == 0) ? snr_db0 : snr_db1) / 10.0));
      nv[a]     = int'(sigma2[a] / 16.0 + 0.5);
      // The corner case reports no noise on antenna 0, which the unit reads as 1
      if (corners && a == 0) nv[a] = 0;
    end

    constellation = shape;
    grid          = $sqrt(real'(N) / MEAN_POWER[constellation]);
    for (int k = 0; k < N; k++) begin
      int i;
      int q;
      qam_point(i, q);
      u_re[k] = grid * real'(i);
      u_im[k] = grid * real'(q);
    end

    for (int a = 0; a < ANTENNAS; a++) begin
      peak_y = 0.0;
      peak_h = 0.0;
      for (int k = 0; k < N; k++) begin
        real nr;
        real ni;
        h_re[a][k] = 0.0;
        h_im[a][k] = 0.0;
        for (int t = 0; t < 3; t++) begin
          real angle;
          angle = -2.0 * PI * real'(k) * real'(taps_pos[t]) / real'(N);
          h_re[a][k] += taps_re[a][t] * $cos(angle) - taps_im[a][t] * $sin(angle);
          h_im[a][k] += taps_re[a][t] * $sin(angle) + taps_im[a][t] * $cos(angle);
        end
        nr         = gauss() * $sqrt(real'(N) * sigma2[a] / 2.0);
        ni         = gauss() * $sqrt(real'(N) * sigma2[a] / 2.0);
        y_re[a][k] = h_re[a][k] * u_re[k] - h_im[a][k] * u_im[k] + nr;
        y_im[a][k] = h_re[a][k] * u_im[k] + h_im[a][k] * u_re[k] + ni;
        if (fabs(y_re[a][k]) > peak_y) peak_y = fabs(y_re[a][k]);
        if (fabs(y_im[a][k]) > peak_y) peak_y = fabs(y_im[a][k]);
        if (fabs(h_re[a][k]) > peak_h) peak_h = fabs(h_re[a][k]);
        if (fabs(h_im[a][k]) > peak_h) peak_h = fabs(h_im[a][k]);
      end
      ey[a] = exponent_for(peak_y);
      eh[a] = exponent_for(peak_h);
      for (int k = 0; k < N; k++) begin
        logic [15:0] yr;
        logic [15:0] yi;
        logic [15:0] hr;
        logic [15:0] hi;
        yr = 16'(quantize(y_re[a][k], ey[a]));
        yi = 16'(quantize(y_im[a][k], ey[a]));
        hr = 16'(quantize(h_re[a][k], eh[a]));
        hi = 16'(quantize(h_im[a][k], eh[a]));
        // and some carriers lose their channel altogether
        if (corners && k % 500 == 7) begin
          hr = '0;
          hi = '0;
        end
        y_buffer[a][k] = {yi, yr};
        h_buffer[a][k] = {hi, hr};
        // The double-precision reference works from the quantized inputs
        y_re[a][k]     = real'($signed(yr)) * 2.0 ** ey[a];
        y_im[a][k]     = real'($signed(yi)) * 2.0 ** ey[a];
        h_re[a][k]     = real'($signed(hr)) * 2.0 ** eh[a];
        h_im[a][k]     = real'($signed(hi)) * 2.0 ** eh[a];
      end
    end

    // Double-precision MMSE with noise-weighted combining
    for (int k = 0; k < N; k++) begin
      real num_re;
      real num_im;
      real den;
      num_re = 0.0;
      num_im = 0.0;
      den    = 0.0;
      for (int a = 0; a < ANTENNAS; a++) begin
        real s;
        s = 16.0 * real'((nv[a] == 0) ? 1 : nv[a]);
        num_re += (h_re[a][k] * y_re[a][k] + h_im[a][k] * y_im[a][k]) / s;
        num_im += (h_re[a][k] * y_im[a][k] - h_im[a][k] * y_re[a][k]) / s;
        den += (h_re[a][k] * h_re[a][k] + h_im[a][k] * h_im[a][k]) / s;
      end
      snr_double[k]  = den;
      x_re_double[k] = num_re / (den + 1.0);
      x_im_double[k] = num_im / (den + 1.0);
    end

    issue_job(job, nv, grid, at_once, wait_cycles);

    // Fixed-point error against double precision, and MER against the sent carriers
    err_power = 0.0;
    sig_power = 0.0;
    fx_err    = 0.0;
    for (int k = 0; k < N; k++) begin
      real xr;
      real xi;
      xr = real'(out_i[k]) / 128.0;
      xi = real'(out_q[k]) / 128.0;
      fx_err += (xr - x_re_double[k]) ** 2 + (xi - x_im_double[k]) ** 2;
      err_power += (xr - u_re[k]) ** 2 + (xi - u_im[k]) ** 2;
      sig_power += u_re[k] ** 2 + u_im[k] ** 2;
    end
    mer_measured = 10.0 * $log10(sig_power / err_power);
    mer_reported = real'(rsp.mer) * 10.0 * $log10(2.0) / 256.0;

    // Combining never does worse than the better antenna alone in double precision,
    // unless a noise variance is reported wrong on purpose
    if (ANTENNAS == 2 && !corners) begin
      int  best;
      real single_err;
      best       = (snr_db0 >= snr_db1) ? 0 : 1;
      single_err = 0.0;
      for (int k = 0; k < N; k++) begin
        real s;
        real den;
        real xr;
        real xi;
        s   = 16.0 * real'((nv[best] == 0) ? 1 : nv[best]);
        den = h_re[best][k] ** 2 + h_im[best][k] ** 2 + s;
        xr  = (h_re[best][k] * y_re[best][k] + h_im[best][k] * y_im[best][k]) / den;
        xi  = (h_re[best][k] * y_im[best][k] - h_im[best][k] * y_re[best][k]) / den;
        single_err += (xr - u_re[k]) ** 2 + (xi - u_im[k]) ** 2;
      end
      $display("job %0d: better antenna alone %.2f dB, combined %.2f dB", job, 10.0 * $log10
               (sig_power / single_err), mer_measured);
      tally.check(mer_measured >= 10.0 * $log10(sig_power / single_err),
                  "combined MER at least that of the better antenna");
    end
    $display(
        "job %0d: MER %.2f dB against the sent carriers, reported %.2f dB, fixed-point noise %.1f dB below signal, %0d cycles",
        job, mer_measured, mer_reported, 10.0 * $log10(sig_power / fx_err), wait_cycles);
    tally.check(10.0 * $log10(sig_power / fx_err) >= 45.0,
                "equalizer share of the numerical budget (45 dB)");
    $display("job %0d: decision-directed MER %.2f dB", job, mer_directed(grid * 128.0));
    tally.check(fabs(mer_reported - mer_directed(grid * 128.0)) < 0.3,
                "reported MER within 0.3 dB of the decision-directed MER in real arithmetic");

    // CSI follows the SNR
    for (int k = 0; k < N; k++) order[k] = k;
    order.sort() with (snr_double[item]);
    bad_monotonic = 0;
    bad_csi       = 0;
    for (int j = 1; j < N; j++) begin
      if (snr_double[order[j]] > snr_double[order[j-1]] * 1.001 &&
          out_csi[order[j]] < out_csi[order[j-1]]) begin
        bad_monotonic++;
      end
    end
    for (int k = 0; k < N; k++) begin
      real expected;
      expected = 8.0 * $ln(snr_double[k]) / $ln(2.0);
      if (expected < 0.0) expected = 0.0;
      if (expected > 255.0) expected = 255.0;
      if (fabs(real'(out_csi[k]) - expected) > 2.0) bad_csi++;
    end
    tally.check(bad_monotonic == 0, $sformatf(
                "CSI decreasing with SNR at %0d carriers", bad_monotonic));
    tally.check(bad_csi == 0, $sformatf("CSI off the log-SNR scale at %0d carriers", bad_csi));
  endtask

  initial begin
    void'($urandom(ANTENNAS * 1000 + 17));
    cycle          = 0;
    job_open       = 1'b0;
    responses      = 0;
    recording      = 1'b1;
    out_gap_errors = 0;
    out_run        = 0;
    req_valid      = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    tally.check(rsp == '0, "response reads 0 before the first job");

    if ($test$plusargs("corners")) begin
      int noise_var [ANTENNAS];
      int exponent_y[ANTENNAS];
      int exponent_h[ANTENNAS];

      for (int a = 0; a < ANTENNAS; a++) noise_var[a] = 100 + 50 * a;

      // Equalized words that are noise, most of them past the outer levels: cross 32QAM
      // corners
      exponent_y = '{default: 6};
      exponent_h = '{default: 0};
      run_random_job(0, 3, noise_var, exponent_y, exponent_h, 14, 0, 3);

      // Denominator exponent below -32
      exponent_y = '{default: -20};
      exponent_h = '{default: -20};
      run_random_job(1, 2, noise_var, exponent_y, exponent_h, 14, 0, 3);

      // Zero numerators at an output shift of 16 and more
      exponent_y = '{default: 63};
      exponent_h = '{default: 3};
      run_random_job(2, 2, noise_var, exponent_y, exponent_h, 1, 97, 3);

      // Antenna exponents more than 63 apart
      for (int a = 0; a < ANTENNAS; a++) begin
        exponent_y[a] = (a == 0) ? 60 : -60;
        exponent_h[a] = (a == 0) ? 40 : -40;
      end
      run_random_job(3, 2, noise_var, exponent_y, exponent_h, 14, 0, 3);

      tally.check(out_gap_errors == 0, "one carrier per cycle, in order, 3780 in a row");
      tally.check(responses == CORNER_JOBS, "one response per job");
      tally.check(corner_decisions_i > 0 && corner_decisions_q > 0, $sformatf(
                  "%0d and %0d decisions on a missing 32QAM corner, with I and with Q the larger part",
                  corner_decisions_i,
                  corner_decisions_q
                  ));
      tally.check(mer_floor_reads > 0, "a MER at its floor");
      tally.check(denominator_clipped > 0, "a denominator exponent below -32");
      tally.check(zero_at_large_shift > 0, "a zero numerator at an output shift of 16");
      if (ANTENNAS == 2) tally.check(far_antenna_clipped > 0, "an antenna shift clipped at 63");
      tally.expected = CORNER_JOBS * 4 + 7 + ((ANTENNAS == 2) ? 1 : 0);
    end else if ($test$plusargs("clean")) begin
      run_clean_job(0);
      tally.check(out_gap_errors == 0, "one carrier per cycle, in order, 3780 in a row");
      tally.check(responses == 1, "one response");
      tally.expected = 4 + 1 + 3;
    end else if ($test$plusargs("scale")) begin
      saturated = 0;
      run_scale_job(0, 30);
      run_scale_job(1, 24);
      run_scale_job(2, 12);
      run_scale_job(3, -14, (ANTENNAS == 2) ? 8 : 2);
      tally.check(out_gap_errors == 0, "one carrier per cycle, in order, 3780 in a row");
      tally.check(responses == SCALE_JOBS, "one response per job");
      tally.check(saturated > 0, "some carriers reach an output shift of 16");
      tally.expected = SCALE_JOBS * 4 + 4;
    end else begin
      run_job(0, 25.0, 15.0, 1'b0);
      run_job(1, 25.0, 15.0, 1'b1);
      run_job(2, 15.0, 25.0, 1'b1);
      run_job(3, 35.0, 35.0, 1'b1);
      reset_mid_job();
      run_job(4, 25.0, 25.0, 1'b1, 1'b1);
      run_job(5, 18.0, 12.0, 1'b1, 1'b0, 0);
      run_job(6, 22.0, 22.0, 1'b1, 1'b0, 1);
      run_job(7, 25.0, 20.0, 1'b1, 1'b0, 3);
      run_job(8, 25.0, 25.0, 1'b1, 1'b0, 2, 1'b1);
      tally.check(out_gap_errors == 0, "one carrier per cycle, in order, 3780 in a row");
      tally.check(responses == JOBS, "one response per completed job, none for the dropped one");
      tally.expected = JOBS * 8 + ((ANTENNAS == 2) ? JOBS - 1 : 0) + 7;
    end
    tally.report();
    $finish;
  end

endmodule
