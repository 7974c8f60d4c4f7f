// Testbench of hfs_fft: transforms, job handshake and reset, with vectors for the checkers
module tb_hfs_fft;
  import hfs_pkg::*;

  localparam int unsigned N = BODY_LEN;
  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int unsigned FULL = 2047 * 16;

  // Bit-true transform of the model: expected points and block exponent of one job, 0 on
  // success and -1 when the arrays or the headroom do not fit
  import "DPI-C" function int hfs_dpi_fft_job(
    input  int headroom,
    input  int in_word [],
    output int out_re  [],
    output int out_im  [],
    output int exponent
  );

  typedef enum int {
    STIM_RANDOM = 0,
    STIM_RANDOM_SHIFT3 = 1,
    STIM_IMPULSE = 2,
    STIM_TONE = 3,
    STIM_SMALL = 4,
    STIM_CORNER = 5,
    STIM_SPARSE = 6,
    STIM_ALTERNATE = 7,
    STIM_AT_ACCEPT = 8,
    STIM_GAUSSIAN = 9,
    STIM_LAST_PEAK = 10,
    STIM_GAUSSIAN_AT_ACCEPT = 11
  } stimulus_e;

  typedef struct {
    stimulus_e stimulus;
    int param;
    int unsigned headroom;
    hfs_fft_kind_e kind;
    logic [FRAME_IDX_W-1:0] frame;
    logic antenna;
  } job_t;

  logic                      clk;
  logic                      rst_n;
  logic                      req_valid;
  logic                      req_ready;
  hfs_fft_req_t              req;
  logic                      rsp_valid;
  hfs_fft_rsp_t              rsp;
  hfs_mem_req_t              operand_req;
  hfs_mem_req_t              scratch_req;
  logic         [MEM_DW-1:0] operand_rdata;
  logic         [MEM_DW-1:0] scratch_rdata;

  hfs_fft dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req          (req),
      .rsp_valid    (rsp_valid),
      .rsp          (rsp),
      .operand_req  (operand_req),
      .operand_rdata(operand_rdata),
      .scratch_req  (scratch_req),
      .scratch_rdata(scratch_rdata)
  );

  tb_fft_ram u_operand (
      .clk  (clk),
      .req  (operand_req),
      .rdata(operand_rdata)
  );

  tb_fft_ram #(
      .SEED(2)
  ) u_scratch (
      .clk  (clk),
      .req  (scratch_req),
      .rdata(scratch_rdata)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Bookkeeping shared by the driver and the monitor
  int unsigned              cycle;
  int unsigned              checks;
  int unsigned              failures;
  int unsigned              completed;
  int unsigned              expected_jobs;
  job_t                     pending           [$];
  job_t                     in_flight;
  bit                       in_flight_valid;
  int unsigned              in_flight_accept;
  logic        [MEM_DW-1:0] in_flight_words   [N];
  logic        [MEM_DW-1:0] last_loaded       [N];
  int unsigned              last_rsp_cycle;
  int unsigned              cycles_first;
  int unsigned              back_to_back_gaps;
  logic        [MEM_DW-1:0] previous_out      [N];
  int                       previous_exponent;
  int                       vectors_file;
  int                       jobs_file;
  string                    scenario;
  bit                       bittrue;
  int                       model_re          [N];
  int                       model_im          [N];
  int                       model_exponent;

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      failures++;
      $display("check failed at cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic logic [MEM_DW-1:0] word(input int re, input int im);
    return {16'(im), 16'(re)};
  endfunction

  function automatic int part(input logic [MEM_DW-1:0] value, input int index);
    logic signed [IQ_W-1:0] half;
    half = index == 0 ? value[IQ_W-1:0] : value[MEM_DW-1:IQ_W];
    return int'(half);
  endfunction

  function automatic int exponent_of(input hfs_fft_rsp_t value);
    logic signed [EXP_W-1:0] exponent;
    exponent = value.exponent;
    return int'(exponent);
  endfunction

  // Stimulus has its own seed, set by +seed
  integer stimulus_seed;

  function automatic int random_range(input int low, input int high);
    int unsigned draw;
    draw = $unsigned($random(stimulus_seed));
    return low + int'(draw % (high - low + 1));
  endfunction

  // Input patterns, written straight into the operand buffer
  task automatic load_input(input job_t job);
    real angle;
    int  re;
    int  im;
    for (int n = 0; n < N; n++) begin
      case (job.stimulus)
        STIM_RANDOM: begin
          re = random_range(-2048, 2047) * 16;
          im = random_range(-2048, 2047) * 16;
        end
        STIM_RANDOM_SHIFT3: begin
          re = part(last_loaded[n], 0) / 2;
          im = part(last_loaded[n], 1) / 2;
        end
        STIM_IMPULSE: begin
          re = n == job.param ? FULL : 0;
          im = n == job.param ? -FULL : 0;
        end
        STIM_TONE: begin
          angle = 2.0 * 3.14159265358979323846 * real'((job.param * n) % N) / real'(N);
          re    = int'($rtoi($floor(real'(FULL) * $cos(angle) + 0.5)));
          im    = int'($rtoi($floor(real'(FULL) * $sin(angle) + 0.5)));
        end
        STIM_SMALL: begin
          re = random_range(-8, 7);
          im = random_range(-8, 7);
        end
        STIM_CORNER: begin
          re = -32768;
          im = -32768;
        end
        STIM_SPARSE: begin
          re = 0;
          im = 0;
        end
        STIM_GAUSSIAN, STIM_GAUSSIAN_AT_ACCEPT: begin
          re = 0;
          im = 0;
          for (int i = 0; i < 4; i++) begin
            re += random_range(-2048, 2047) * 4;
            im += random_range(-2048, 2047) * 4;
          end
        end
        // The first pass writes its largest word last, which the headroom must still include
        STIM_LAST_PEAK: begin
          re = n == 944 ? 32767 : 0;
          im = n == 3779 ? 32767 : 0;
        end
        STIM_AT_ACCEPT: begin
          re = random_range(-2048, 2047) * 16;
          im = random_range(-2048, 2047) * 16;
        end
        STIM_ALTERNATE: begin
          re = n % 2 == 0 ? 32767 : -32768;
          im = n % 2 == 0 ? -32768 : 32767;
        end
        default: begin
          re = 0;
          im = 0;
        end
      endcase
      u_operand.mem[n] = word(re, im);
    end
    if (job.stimulus == STIM_SPARSE) begin
      for (int tap = 0; tap < 6; tap++) begin
        u_operand.mem[random_range(0, N-1)] =
            word(random_range(-8192, 8191), random_range(-8192, 8191));
      end
    end
  endtask

  // Request driver: one request presented and held until accepted
  task automatic submit(input job_t job);
    @(posedge clk);
    #1;
    if (job.stimulus != STIM_AT_ACCEPT && job.stimulus != STIM_GAUSSIAN_AT_ACCEPT) load_input(job);
    for (int n = 0; n < N; n++) last_loaded[n] = u_operand.mem[n];
    pending.push_back(job);
    req_valid    = 1'b1;
    req.kind     = job.kind;
    req.frame    = job.frame;
    req.antenna  = job.antenna;
    req.headroom = FFT_HEADROOM_W'(job.headroom);
    do @(posedge clk); while (!req_ready);
    #1;
    req_valid = 1'b0;
    req       = '0;
  endtask

  task automatic wait_idle();
    while (in_flight_valid || pending.size() != 0) @(posedge clk);
  endtask

  task automatic run_alone(input job_t job);
    submit(job);
    wait_idle();
  endtask

  // Monitor: responses, then acceptance, then vectors
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (in_flight_valid && req_valid && !rsp_valid) begin
        check(!req_ready, "a waiting request sees ready low until the response");
      end
      if (rsp_valid) begin
        int unsigned cycles;
        int          exponent;
        check(in_flight_valid, "response with a job in flight");
        if (in_flight_valid) begin
          cycles          = cycle - in_flight_accept;
          exponent        = exponent_of(rsp);
          in_flight_valid = 1'b0;
          check(rsp.frame == in_flight.frame && rsp.antenna == in_flight.antenna,
                "response carries the request's frame and antenna");
          if (completed == 0) cycles_first = cycles;
          check(cycles == cycles_first, "every transform takes the same number of cycles");
          if (in_flight.stimulus == STIM_RANDOM_SHIFT3) begin
            bit same;
            same = 1'b1;
            for (int n = 0; n < N; n++) same &= u_operand.mem[n] == previous_out[n];
            check(same && exponent == previous_exponent - 1,
                  "input shifted by 3 with headroom 1 gives the same words, exponent less one");
          end
          if (bittrue) begin
            for (int n = 0; n < N; n++) begin
              int seen_re;
              int seen_im;
              seen_re = part(u_operand.mem[n], 0);
              seen_im = part(u_operand.mem[n], 1);
              if (seen_re != model_re[n] || seen_im != model_im[n]) begin
                $fatal(1, "job %0d point %0d: %0d %0d, the model gives %0d %0d", completed, n,
                       seen_re, seen_im, model_re[n], model_im[n]);
              end
            end
            check(exponent == model_exponent, $sformatf(
                  "job %0d: every point equal to the model, exponent %0d against %0d",
                  completed,
                  exponent,
                  model_exponent
                  ));
          end
          for (int n = 0; n < N; n++) begin
            logic [MEM_DW-1:0] in_word;
            logic [MEM_DW-1:0] out_word;
            in_word  = in_flight_words[n];
            out_word = u_operand.mem[n];
            $fdisplay(vectors_file, "%0d %0d %0d %0d %0d %0d %0d %0d %0d", completed,
                      int'(in_flight.kind), in_flight.headroom, n, part(in_word, 0), part(
                      in_word, 1), part(out_word, 0), part(out_word, 1), exponent);
            previous_out[n] = out_word;
          end
          $fdisplay(jobs_file, "%0d %0d %0d %0d %0d %0d %0d", completed, int'(in_flight.kind),
                    in_flight.headroom, exponent, cycles, int'(in_flight.stimulus),
                    in_flight.param);
          $display("job %0d: stimulus %0d, exponent %0d, %0d cycles", completed,
                   int'(in_flight.stimulus), exponent, cycles);
          previous_exponent = exponent;
          completed++;
          last_rsp_cycle = cycle;
        end
      end
      if (req_valid && req_ready) begin
        check(!in_flight_valid, "no request accepted while a job runs");
        check(pending.size() != 0, "accepted request was presented by the driver");
        in_flight        = pending.pop_front();
        in_flight_valid  = 1'b1;
        in_flight_accept = cycle;
        // The first read follows two cycles after acceptance, so the buffer can still be loaded
        if (in_flight.stimulus == STIM_AT_ACCEPT || in_flight.stimulus == STIM_GAUSSIAN_AT_ACCEPT)
          load_input(in_flight);
        for (int n = 0; n < N; n++) in_flight_words[n] = u_operand.mem[n];
        if (bittrue) begin
          int in_word[N];
          int status;
          for (int n = 0; n < N; n++) in_word[n] = int'(in_flight_words[n]);
          status = hfs_dpi_fft_job(int'(in_flight.headroom), in_word, model_re, model_im,
                                   model_exponent);
          if (status != 0) $fatal(1, "job %0d: the model refused the job", completed);
        end
        if (last_rsp_cycle == cycle) back_to_back_gaps++;
      end
    end
  end

  // Ports stay quiet through reset
  always @(posedge clk) begin
    if (!rst_n) begin
      check(!operand_req.en && !scratch_req.en && !rsp_valid && !req_ready, "ports quiet in reset");
    end
  end

  function automatic job_t make_job(input stimulus_e stimulus, input int param,
                                    input int unsigned headroom, input hfs_fft_kind_e kind);
    static int unsigned frame = 0;
    job_t               job;
    job.stimulus = stimulus;
    job.param    = param;
    job.headroom = headroom;
    job.kind     = kind;
    job.frame    = FRAME_IDX_W'(frame * 7 + 3);
    job.antenna  = frame[0];
    frame++;
    return job;
  endfunction

  // Reset in the middle of a transform, then a request in the first cycle after it
  task automatic reset_during(input int unsigned delay, input int state = -1);
    job_t job;
    job = make_job(STIM_RANDOM, 0, 0, HFS_FFT_BODY);
    submit(job);
    if (state < 0) repeat (delay) @(posedge clk);
    else while (int'(dut.state) != state) @(posedge clk);
    #2;
    $display("reset %0d cycles after acceptance", cycle - in_flight_accept);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    check(in_flight_valid, "the aborted job was in flight");
    in_flight_valid = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    job   = make_job(STIM_RANDOM, 0, 0, HFS_FFT_CHANNEL);
    load_input(job);
    for (int n = 0; n < N; n++) last_loaded[n] = u_operand.mem[n];
    pending.push_back(job);
    req_valid    = 1'b1;
    req.kind     = job.kind;
    req.frame    = job.frame;
    req.antenna  = job.antenna;
    req.headroom = '0;
    @(posedge clk);
    check(!req_ready, "ready low in the first cycle after reset");
    @(posedge clk);
    check(req_ready, "ready in the second cycle after reset");
    #1;
    req_valid = 1'b0;
    req       = '0;
    expected_jobs++;
    wait_idle();
  endtask

  initial begin
    int unsigned seed;
    cycle             = 0;
    checks            = 0;
    failures          = 0;
    completed         = 0;
    expected_jobs     = 0;
    last_rsp_cycle    = '1;
    back_to_back_gaps = 0;
    rst_n             = 1'b1;
    req_valid         = 1'b0;
    req               = '0;
    seed              = 7;
    void'($value$plusargs("seed=%d", seed));
    stimulus_seed = seed;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "sqnr";
    bittrue      = $test$plusargs("bittrue");
    vectors_file = $fopen("fft_vectors.txt", "w");
    jobs_file    = $fopen("fft_jobs.txt", "w");
    #1 rst_n = 1'b0;
    $fdisplay(vectors_file, "# job kind headroom point in_re in_im out_re out_im exponent");
    $fdisplay(jobs_file, "# job kind headroom exponent cycles stimulus param");
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    if (scenario == "sqnr") begin
      for (int i = 0; i < 16; i++) begin
        run_alone(make_job(STIM_RANDOM, 0, 0, HFS_FFT_BODY));
      end
      run_alone(make_job(STIM_RANDOM_SHIFT3, 0, 1, HFS_FFT_BODY));
      run_alone(make_job(STIM_IMPULSE, 0, 0, HFS_FFT_CHANNEL));
      run_alone(make_job(STIM_IMPULSE, 1234, 0, HFS_FFT_CHANNEL));
      run_alone(make_job(STIM_TONE, 17, 0, HFS_FFT_BODY));
      run_alone(make_job(STIM_TONE, 3001, 0, HFS_FFT_BODY));
      run_alone(make_job(STIM_SMALL, 0, 12, HFS_FFT_BODY));
      run_alone(make_job(STIM_CORNER, 0, 0, HFS_FFT_BODY));
      run_alone(make_job(STIM_SPARSE, 0, 2, HFS_FFT_CHANNEL));
      run_alone(make_job(STIM_ALTERNATE, 0, 0, HFS_FFT_BODY));
      run_alone(make_job(STIM_GAUSSIAN, 0, 0, HFS_FFT_BODY));
      run_alone(make_job(STIM_LAST_PEAK, 0, 0, HFS_FFT_BODY));
      expected_jobs = 27;
    end else begin
      // Back-to-back, each request presented while the previous transform runs
      submit(make_job(STIM_RANDOM, 0, 0, HFS_FFT_BODY));
      submit(make_job(STIM_AT_ACCEPT, 0, 0, HFS_FFT_CHANNEL));
      submit(make_job(STIM_AT_ACCEPT, 0, 0, HFS_FFT_BODY));
      wait_idle();
      check(back_to_back_gaps == 2, "each queued request accepted in the response cycle");

      // A full-scale last word just before a quieter job must not set that job's shifts
      submit(make_job(STIM_TONE, 3779, 0, HFS_FFT_BODY));
      submit(make_job(STIM_GAUSSIAN_AT_ACCEPT, 0, 0, HFS_FFT_BODY));
      wait_idle();
      check(back_to_back_gaps == 3, "the quieter job accepted in the response cycle");
      expected_jobs = 5;
      reset_during(9000);
      reset_during(cycles_first - 4);
      reset_during(3);
      for (int i = 0; i < 4; i++) reset_during(int'(random_range(10, int'(cycles_first) - 4)));

      // Resets while the headroom drains and while the next pass starts
      reset_during(0, 2);
      reset_during(0, 3);
    end

    repeat (10) @(posedge clk);
    check(completed == expected_jobs, $sformatf("%0d jobs completed", expected_jobs));
    $fclose(vectors_file);
    $fclose(jobs_file);
    $display("test-fft_%s: %0d transforms, %0d cycles each", scenario, completed, cycles_first);
    if (failures == 0 && checks > 0) begin
      $display("testbench: %0d checks passed", checks);
      $display("RESULT: PASS");
    end else begin
      $display("testbench: %0d of %0d checks failed", failures, checks);
      $display("RESULT: FAIL");
    end
    $finish;
  end

  initial begin
    #(WATCHDOG * 10);
    $display("RESULT: FAIL watchdog expired after %0d cycles", WATCHDOG);
    $finish;
  end

endmodule
