// Boundary probes of the top-level testbench, bound into the units by module name

// Busy cycles of the shared resources, per locked frame window
package top_busy_pkg;
  longint unsigned busy_max[string];
  longint unsigned busy_sum[string];
  int unsigned windows[string];
  longint unsigned window_max = 0;

  // Longest job of each job unit
  longint unsigned job_max[string];
  int unsigned jobs[string];

  // Frame-store reuse: frames whose first row found their store free, and the least time
  // between the release of the store and that row
  int unsigned reuse_frames = 0;
  int unsigned reuse_late = 0;
  longint reuse_slack = -1;

  // Channel estimates of locked heads, and those with every tap slot in use
  int unsigned cir_heads = 0;
  int unsigned cir_full = 0;
endpackage

// Vector files and columns shared by the probes
package top_probe_pkg;
  import hfs_pkg::*;

  function automatic int open_log(input string path, input string header);
    int file;
    file = $fopen(path, "w");
    $fwrite(file, "%s\n", header);
    return file;
  endfunction

  // Fields go through typed variables before printing, so the signs come out right
  function automatic void write_iq(input int file, input hfs_cplx_t value);
    logic signed [IQ_W-1:0] re;
    logic signed [IQ_W-1:0] im;
    re = value.re;
    im = value.im;
    $fwrite(file, " %0d %0d", re, im);
  endfunction

  function automatic void write_acc(input int file, input hfs_acc_t value);
    logic signed [CORR_ACC_W-1:0] re;
    logic signed [CORR_ACC_W-1:0] im;
    re = value.re;
    im = value.im;
    $fwrite(file, " %0d %0d", re, im);
  endfunction

  function automatic int move_step(input hfs_move_e move);
    return move == HFS_MOVE_LATE ? 1 : move == HFS_MOVE_EARLY ? -1 : 0;
  endfunction

  function automatic int head_length(input hfs_head_mode_t mode);
    return int'(mode.pre_len) + (1 << mode.degree) - 1 + int'(mode.post_len);
  endfunction
endpackage

module top_acq_probe
  import hfs_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             frame_valid,
    input hfs_frame_event_t frame_event,
    input logic             lock_lost
);

  int                                file;
  longint unsigned                   cycle;
  logic                              have_previous;
  logic                              previous_locked;
  logic            [  SYM_IDX_W-1:0] previous_t0;
  logic            [FRAME_IDX_W-1:0] previous_frame;
  int                                spacing;
  int                                frame_len;
  int                                move;
  logic            [  SYM_IDX_W-1:0] t0;
  logic            [FRAME_IDX_W-1:0] frame;
  logic            [PHASE_IDX_W-1:0] phase;

  initial begin
    cycle = 0;
    file = top_probe_pkg::open_log("top_events.txt",
                                   "# cycle t0 frame phase locked move discard spacing");
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Spacing of locked heads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_previous   <= 1'b0;
      previous_locked <= 1'b0;
      previous_t0     <= '0;
      previous_frame  <= '0;
    end else begin
      if (frame_valid) begin
        frame_len = top_probe_pkg::head_length(frame_event.mode) + int'(BODY_LEN);
        spacing   = have_previous ? int'($signed(frame_event.t0 - previous_t0)) - frame_len : 0;
        move      = top_probe_pkg::move_step(frame_event.move);
        t0        = frame_event.t0;
        frame     = frame_event.frame;
        phase     = frame_event.phase;
        $fwrite(file, "%0d %0d %0d %0d %0d %0d %0d %0d\n", cycle, t0, frame, phase,
                frame_event.locked, move, frame_event.discard, spacing);
        top_tb_pkg::events_seen++;
        if (frame_event.locked) top_tb_pkg::locked_events++;
        if (move != 0) top_tb_pkg::moves_seen++;

        // Two locked heads in a row: the boundary moves by the reported step, at
        // most one symbol. No event is sent while searching, so the first head after a
        // relock carries the next frame index at any distance, and lock_lost starts a new row.
        if (have_previous && previous_locked && frame_event.locked && !frame_event.discard &&
          frame_event.frame == previous_frame + 1'b1) begin
          top_tb_pkg::spacing_pairs++;
          if (spacing > int'(top_tb_pkg::spacing_largest) ||
              -spacing > int'(top_tb_pkg::spacing_largest))
            top_tb_pkg::spacing_largest = spacing < 0 ? -spacing : spacing;
          if (spacing != move) begin
            top_tb_pkg::spacing_errors++;
            $display("TOP-CHECK: frame %0d spacing %0d against move %0d", frame_event.frame,
                     spacing, move);
          end
        end
        have_previous   <= 1'b1;
        previous_locked <= frame_event.locked;
        previous_t0     <= frame_event.t0;
        previous_frame  <= frame_event.frame;
      end
      if (lock_lost) previous_locked <= 1'b0;
    end
  end

  final $fclose(file);

endmodule

module top_eq_probe
  import hfs_pkg::*;
#(
    parameter hfs_cfg_t CFG = HFS_CFG_BUILD
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input hfs_eq_cfg_t                                  cfg,
    input logic                                         req_valid,
    input logic                                         req_ready,
    input hfs_eq_req_t                                  req,
    input hfs_eq_ant_t   [CFG.antennas-1:0]             ant,
    input hfs_mem_req_t  [CFG.antennas-1:0]             y_mem,
    input logic          [CFG.antennas-1:0][MEM_DW-1:0] y_rdata,
    input hfs_mem_req_t  [CFG.antennas-1:0]             h_mem,
    input logic          [CFG.antennas-1:0][MEM_DW-1:0] h_rdata,
    input logic                                         out_valid,
    input logic          [   CARRIER_W-1:0]             out_addr,
    input hfs_out_word_t                                out_word,
    input logic                                         rsp_valid,
    input hfs_eq_rsp_t                                  rsp
);

  localparam int A = CFG.antennas;

  logic                           enabled;
  int                             job_file;
  int                             in_file;
  int                             out_file;
  int                             rsp_file;
  int                             seq;
  logic          [JOB_RD_LAT-1:0] read_valid;
  logic          [ CARRIER_W-1:0] read_addr  [JOB_RD_LAT];

  // Fields go through typed variables before printing, so the signs come out right
  string                          header;
  hfs_eq_ant_t                    ant_word;
  hfs_out_word_t                  word;
  hfs_eq_rsp_t                    response;
  logic signed   [     EXP_W-1:0] exponent_y;
  logic signed   [     EXP_W-1:0] exponent_h;
  logic          [   NOISE_W-1:0] noise_var;
  logic signed   [      IQ_W-1:0] part       [         2];

  initial begin
    enabled = $test$plusargs("probe");
    if (enabled) begin
      header = "# seq frame phase antennas constellation grid_step csi_scale";
      for (int a = 0; a < A; a++) header = {header, $sformatf(" ey%0d eh%0d nv%0d", a, a, a)};
      job_file = top_probe_pkg::open_log("eq/eq_job.txt", header);
      header   = "# seq k";
      for (int a = 0; a < A; a++)
      header = {header, $sformatf(" yr%0d yi%0d hr%0d hi%0d", a, a, a, a)};
      in_file  = top_probe_pkg::open_log("eq/eq_in.txt", header);
      out_file = top_probe_pkg::open_log("eq/eq_out.txt", "# seq k i q csi");
      rsp_file = top_probe_pkg::open_log("eq/eq_rsp.txt", "# seq frame exponent mer");
    end
    seq = -1;
  end

  // Job, read data after the read latency, output words, response
  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= '0;
    end else begin
      if (req_valid && req_ready) begin
        seq = seq + 1;
        top_tb_pkg::eq_jobs++;
        if (enabled) begin
          $fwrite(job_file, "%0d %0d %0d %0d %0d %0d %0d", seq, req.frame, req.phase, A,
                  cfg.constellation, cfg.grid_step, cfg.csi_scale);
          for (int a = 0; a < A; a++) begin
            ant_word   = ant[a];
            exponent_y = ant_word.exponent_y;
            exponent_h = ant_word.exponent_h;
            noise_var  = ant_word.noise_var;
            $fwrite(job_file, " %0d %0d %0d", exponent_y, exponent_h, noise_var);
          end
          $fwrite(job_file, "\n");
        end
      end
      read_valid[0] <= y_mem[0].en && !y_mem[0].we;
      read_addr[0]  <= CARRIER_W'(y_mem[0].addr);
      for (int s = 1; s < JOB_RD_LAT; s++) begin
        read_valid[s] <= read_valid[s-1];
        read_addr[s]  <= read_addr[s-1];
      end
      if (enabled && read_valid[JOB_RD_LAT-1]) begin
        $fwrite(in_file, "%0d %0d", seq, read_addr[JOB_RD_LAT-1]);
        for (int a = 0; a < A; a++) begin
          top_probe_pkg::write_iq(in_file, y_rdata[a][31:0]);
          top_probe_pkg::write_iq(in_file, h_rdata[a][31:0]);
        end
        $fwrite(in_file, "\n");
      end
      if (enabled && out_valid) begin
        word    = out_word;
        part[0] = word.i;
        part[1] = word.q;
        $fwrite(out_file, "%0d %0d %0d %0d %0d\n", seq, out_addr, part[0], part[1], word.csi);
      end
      if (enabled && rsp_valid) begin
        response   = rsp;
        exponent_y = response.exponent;
        $fwrite(rsp_file, "%0d %0d %0d %0d\n", seq, response.frame, exponent_y, response.mer);
      end
    end
  end

  final
    if (enabled) begin
      $fclose(job_file);
      $fclose(in_file);
      $fclose(out_file);
      $fclose(rsp_file);
    end

endmodule

module top_rsmp_probe
  import hfs_pkg::*;
#(
    parameter hfs_cfg_t CFG = HFS_CFG_BUILD
) (
    input logic                              clk,
    input logic                              rst_n,
    input hfs_rsmp_cfg_t                     cfg,
    input logic           [CFG.antennas-1:0] fifo_rvalid,
    input logic           [CFG.antennas-1:0] fifo_rready,
    input hfs_fifo_word_t [CFG.antennas-1:0] fifo_rdata,
    input logic                              tnco_upd_valid,
    input hfs_tnco_upd_t                     tnco_upd,
    input logic                              cnco_upd_valid,
    input hfs_cnco_upd_t                     cnco_upd,
    input logic                              half_valid,
    input logic                              half_on_time,
    input hfs_cplx_t      [CFG.antennas-1:0] half_iq,
    input logic                              sym_valid,
    input hfs_sym_meta_t                     sym_meta,
    input hfs_cplx_t      [CFG.antennas-1:0] sym_iq
);

  localparam int A = CFG.antennas;

  logic                           enabled;
  logic                           config_written;
  int                             in_file;
  int                             upd_file;
  int                             half_file;
  int                             sym_file;
  longint                         pops;
  longint                         halves;
  longint                         next_symbol;
  hfs_fifo_word_t                 fifo_word;
  hfs_tnco_upd_t                  timing;
  hfs_cnco_upd_t                  carrier;
  logic signed    [         15:0] coef;
  logic signed    [         11:0] adc_re;
  logic signed    [         11:0] adc_im;
  logic signed    [         31:0] freq;
  logic signed    [TNCO_FRAC_W:0] step;

  initial begin
    enabled = $test$plusargs("probe");
    if (enabled) begin
      in_file   = top_probe_pkg::open_log("rsmp/rsmp_in.txt", "# i antenna re im brk");
      upd_file  = top_probe_pkg::open_log("rsmp/rsmp_upd.txt", "# kind apply_at value step late");
      half_file = top_probe_pkg::open_log("rsmp/rsmp_half.txt", "# h antenna re im on_time");
      sym_file  = top_probe_pkg::open_log("rsmp/rsmp_sym.txt", "# s antenna re im brk");
    end
    config_written = 1'b0;
    pops           = 0;
    halves         = 0;
    next_symbol    = 0;
  end

  // The configuration is taken at the first pop and must not change afterwards
  task automatic write_config();
    int file;
    file = $fopen("rsmp/rsmp_cfg.txt", "w");
    $fwrite(file, "# antennas tnco_nominal fir_taps\n%0d %0d %0d\n", A, cfg.tnco_nominal,
            cfg.fir_taps);
    $fclose(file);
    file = $fopen("rsmp/rsmp_coef.txt", "w");
    $fwrite(file, "# d coef\n");
    for (int d = 0; d < FIR_HALF_TAPS; d++) begin
      coef = cfg.fir_coef[d];
      $fwrite(file, "%0d %0d\n", d, coef);
    end
    $fclose(file);
  endtask

  always @(posedge clk) begin
    if (enabled && rst_n) begin
      if (&fifo_rvalid && fifo_rready[0]) begin
        if (!config_written) begin
          write_config();
          config_written = 1'b1;
        end
        for (int a = 0; a < A; a++) begin
          fifo_word = fifo_rdata[a];
          adc_re    = fifo_word.iq.re;
          adc_im    = fifo_word.iq.im;
          $fwrite(in_file, "%0d %0d %0d %0d %0d\n", pops, a, adc_re, adc_im, fifo_word.brk);
        end
        pops = pops + 1;
      end
      if (tnco_upd_valid) begin
        timing = tnco_upd;
        step   = timing.phase_step;
        $fwrite(upd_file, "0 %0d %0d %0d %0d\n", timing.apply_at, timing.rate, step, $signed
                (timing.apply_at - 32'(next_symbol)) < 0);
      end
      if (cnco_upd_valid) begin
        carrier = cnco_upd;
        freq    = carrier.freq;
        $fwrite(upd_file, "1 %0d %0d 0 %0d\n", carrier.apply_at, freq, $signed
                (carrier.apply_at - 32'(next_symbol)) < 0);
      end
      if (half_valid) begin
        for (int a = 0; a < A; a++) begin
          $fwrite(half_file, "%0d %0d", halves, a);
          top_probe_pkg::write_iq(half_file, half_iq[a]);
          $fwrite(half_file, " %0d\n", half_on_time);
        end
        halves = halves + 1;
      end
      if (sym_valid) begin
        for (int a = 0; a < A; a++) begin
          $fwrite(sym_file, "%0d %0d", sym_meta.idx, a);
          top_probe_pkg::write_iq(sym_file, sym_iq[a]);
          $fwrite(sym_file, " %0d\n", sym_meta.brk);
        end
        next_symbol = longint'(sym_meta.idx) + 1;
      end
    end
  end

  final
    if (enabled) begin
      $fclose(in_file);
      $fclose(upd_file);
      $fclose(half_file);
      $fclose(sym_file);
    end

endmodule

module top_fft_probe
  import hfs_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      req_valid,
    input logic                      req_ready,
    input hfs_fft_req_t              req,
    input logic                      rsp_valid,
    input hfs_fft_rsp_t              rsp,
    input hfs_mem_req_t              operand_req,
    input logic         [MEM_DW-1:0] operand_rdata
);

  localparam int POINTS = BODY_LEN;

  logic                          enabled;
  int                            vector_file;
  int                            job_file;
  int                            frame_file;
  int                            job;
  logic                          running;
  longint                        started;
  longint                        cycle;
  hfs_fft_req_t                  request;
  hfs_fft_rsp_t                  response;
  logic         [    MEM_DW-1:0] input_word  [    POINTS];
  logic         [    MEM_DW-1:0] output_word [    POINTS];
  logic                          input_seen  [    POINTS];
  logic         [JOB_RD_LAT-1:0] read_valid;
  logic         [    MEM_AW-1:0] read_addr   [JOB_RD_LAT];
  hfs_mem_req_t                  port;
  logic signed  [          15:0] part        [         4];
  logic signed  [     EXP_W-1:0] exponent;

  initial begin
    enabled = $test$plusargs("probe");
    if (enabled) begin
      vector_file = top_probe_pkg::open_log(
          "fft/fft_vectors.txt", "# job kind headroom point in_re in_im out_re out_im exponent");
      job_file = top_probe_pkg::open_log("fft/fft_jobs.txt",
                                         "# job kind headroom exponent cycles stimulus param");
      frame_file = top_probe_pkg::open_log("fft/fft_frames.txt", "# job frame antenna");
    end
    job     = 0;
    running = 1'b0;
    cycle   = 0;
  end

  // Inputs are the first read of each point, outputs the last write
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (!rst_n) begin
      running = 1'b0;
      read_valid <= '0;
    end else if (enabled) begin
      port = operand_req;
      if (req_valid && req_ready) begin
        request = req;
        running = 1'b1;
        started = cycle;
        for (int n = 0; n < POINTS; n++) input_seen[n] = 1'b0;
      end
      read_valid[0] <= running && port.en && !port.we;
      read_addr[0]  <= port.addr;
      for (int s = 1; s < JOB_RD_LAT; s++) begin
        read_valid[s] <= read_valid[s-1];
        read_addr[s]  <= read_addr[s-1];
      end
      if (read_valid[JOB_RD_LAT-1] && int'(read_addr[JOB_RD_LAT-1]) < POINTS &&
          !input_seen[read_addr[JOB_RD_LAT-1]]) begin
        input_seen[read_addr[JOB_RD_LAT-1]] = 1'b1;
        input_word[read_addr[JOB_RD_LAT-1]] = operand_rdata;
      end
      if (running && port.en && port.we && int'(port.addr) < POINTS)
        output_word[port.addr] = port.wdata;
      if (running && rsp_valid) begin
        response = rsp;
        exponent = response.exponent;
        for (int n = 0; n < POINTS; n++) begin
          part[0] = input_word[n][15:0];
          part[1] = input_word[n][31:16];
          part[2] = output_word[n][15:0];
          part[3] = output_word[n][31:16];
          $fwrite(vector_file, "%0d %0d %0d %0d %0d %0d %0d %0d %0d\n", job, request.kind,
                  request.headroom, n, part[0], part[1], part[2], part[3], exponent);
        end
        $fwrite(job_file, "%0d %0d %0d %0d %0d 0 0\n", job, request.kind, request.headroom,
                exponent, cycle - started);
        $fwrite(frame_file, "%0d %0d %0d\n", job, request.frame, request.antenna);
        job     = job + 1;
        running = 1'b0;
      end
    end
  end

  final
    if (enabled) begin
      $fclose(vector_file);
      $fclose(job_file);
      $fclose(frame_file);
    end

endmodule

// One end of a connection in hfs_top, recorded so both ends can be compared
module top_link_probe #(
    parameter int    WIDTH   = 1,
    parameter string NAME    = "link",
    parameter int    DELAY   = 0,
    parameter bit    CHANGES = 1'b0
) (
    input logic          clk,
    input logic          rst_n,
    input logic          valid,
    input logic [2047:0] data
);

  logic             enabled;
  int               file;
  logic [  DELAY:0] pipe;
  logic             have_last;
  logic [WIDTH-1:0] last;

  initial begin
    enabled = $test$plusargs("chain");
    if (enabled) begin
      file = top_probe_pkg::open_log({"links/", NAME, ".txt"}, "# time value");
    end
    have_last = 1'b0;
    pipe      = '0;
  end

  // Read data is taken DELAY cycles after the request that asked for it
  always @(posedge clk) begin
    for (int s = DELAY; s > 0; s--) pipe[s] = pipe[s-1];
    pipe[0] = valid;
    if (enabled && rst_n) begin
      if (CHANGES) begin
        if (!have_last || data[WIDTH-1:0] != last)
          $fwrite(file, "%0d %h\n", $time, data[WIDTH-1:0]);
        have_last = 1'b1;
        last      = data[WIDTH-1:0];
      end else if (pipe[DELAY]) begin
        $fwrite(file, "%0d %h\n", $time, data[WIDTH-1:0]);
      end
    end else begin
      have_last = 1'b0;
    end
  end

  final if (enabled) $fclose(file);

endmodule

// Correlator requests and beats at one unit, in the files of the correlator section
module top_corr_probe
  import hfs_pkg::*;
#(
    parameter hfs_cfg_t CFG = HFS_CFG_BUILD,
    parameter string    DIR = "corr"
) (
    input logic                             clk,
    input logic                             rst_n,
    input hfs_acq_cfg_t                     cfg,
    input logic                             sym_valid,
    input hfs_sym_meta_t                    sym_meta,
    input hfs_cplx_t     [CFG.antennas-1:0] sym,
    input logic                             off_valid,
    input hfs_cplx_t     [CFG.antennas-1:0] off,
    input logic                             flush,
    input logic                             req_valid,
    input logic                             req_ready,
    input hfs_corr_req_t                    req,
    input logic                             rsp_valid,
    input hfs_corr_rsp_t                    rsp,
    input hfs_acc_t      [CFG.antennas-1:0] rsp_value
);

  localparam int A = CFG.antennas;

  logic                    enabled;
  logic                    config_written;
  int                      sym_file;
  int                      rsp_file;
  int                      seq;
  int                      open_requests  [$];
  string                   request_text   [$];
  bit                      request_flushed[$];
  string                   columns;
  logic signed [LAG_W-1:0] lag;
  hfs_cplx_t   [    A-1:0] off_held;

  initial begin
    off_held = '0;
    enabled  = $test$plusargs("chain");
    if (enabled) begin
      columns = "";
      for (int a = 0; a < A; a++) columns = {columns, $sformatf(" re%0d im%0d", a, a)};
      for (int a = 0; a < A; a++) columns = {columns, $sformatf(" hre%0d him%0d", a, a)};
      sym_file = top_probe_pkg::open_log({DIR, "/sym.txt"}, {"# idx brk", columns});
      rsp_file = top_probe_pkg::open_log({DIR, "/corr_rsp.txt"},
                                         {"# seq pass lag frame last energy", columns});
    end
    config_written = 1'b0;
    seq            = 0;
  end

  // The configuration is fixed by the commit before the first request
  task automatic write_config();
    int file;
    file = $fopen({DIR, "/cfg.txt"}, "w");
    $fwrite(file, "# degree pre_len post_len pn_taps pn_base margin antennas\n");
    $fwrite(file, "%0d %0d %0d %0d %0d %0d %0d\n", cfg.mode.degree, cfg.mode.pre_len,
            cfg.mode.post_len, cfg.pn_taps, cfg.pn_base, cfg.margin, A);
    $fclose(file);
    file = $fopen({DIR, "/acq_cfg.txt"}, "w");
    $fwrite(file, "# settle_syms coarse_bypass coarse_d1 coarse_d2 coarse_avg wrap_dist");
    $fwrite(file, " search_eta search_adapt_shift search_timeout confirm_count bsw fsw");
    $fwrite(file, " switch_margin switch_frames path_thr thr_floor thr_avg_shift loss_count");
    $fwrite(file, " reacq_limit phase_count alias_heads alias_exit scan_enable\n");
    $fwrite(file, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
            cfg.settle_syms, cfg.coarse_bypass, cfg.coarse_d1, cfg.coarse_d2, cfg.coarse_avg,
            cfg.wrap_dist, cfg.search_eta, cfg.search_adapt_shift, cfg.search_timeout,
            cfg.confirm_count, cfg.bsw, cfg.fsw, cfg.switch_margin, cfg.switch_frames,
            cfg.path_thr, cfg.thr_floor, cfg.thr_avg_shift, cfg.loss_count, cfg.reacq_limit);
    $fwrite(file, " %0d %0d %0d %0d\n", cfg.phase_count, cfg.alias_heads, cfg.alias_exit,
            cfg.scan_enable);
    $fclose(file);
  endtask

  // A flush or a reset drops every open request
  always @(posedge clk) begin
    if (enabled && !rst_n) begin
      foreach (open_requests[i]) request_flushed[open_requests[i]] = 1'b1;
      open_requests.delete();
    end else if (enabled) begin
      if (sym_valid) begin
        $fwrite(sym_file, "%0d %0d", sym_meta.idx, sym_meta.brk);
        for (int a = 0; a < A; a++) top_probe_pkg::write_iq(sym_file, sym[a]);
        for (int a = 0; a < A; a++) top_probe_pkg::write_iq(sym_file, off_held[a]);
        $fwrite(sym_file, "\n");
      end
      if (off_valid) off_held = off;

      if (rsp_valid) begin
        lag = rsp.lag;
        $fwrite(rsp_file, "%0d %0d %0d %0d %0d %0d",
                open_requests.size() > 0 ? open_requests[0] : -1, rsp.pass, lag, rsp.frame,
                rsp.last, rsp.energy);
        for (int a = 0; a < A; a++) top_probe_pkg::write_acc(rsp_file, rsp_value[a]);
        for (int a = 0; a < A; a++) top_probe_pkg::write_acc(rsp_file, rsp.half[a]);
        $fwrite(rsp_file, "\n");
        if (rsp.last && open_requests.size() > 0) void'(open_requests.pop_front());
      end

      if (flush) begin
        foreach (open_requests[i]) request_flushed[open_requests[i]] = 1'b1;
        open_requests.delete();
      end

      if (req_valid && req_ready && !flush) begin
        if (!config_written) begin
          write_config();
          config_written = 1'b1;
        end
        lag = req.lag_first;
        request_text.push_back($sformatf(
                               "%0d %0d %0d %0d %0d %0d %0d %0d",
                               seq,
                               req.pass,
                               req.first,
                               lag,
                               req.lags,
                               req.delay,
                               req.state,
                               req.frame
                               ));
        request_flushed.push_back(1'b0);
        open_requests.push_back(seq);
        seq++;
      end
    end
  end

  // Requests go out at the end, once their flush flags are known
  final
    if (enabled) begin
      int file;
      file = top_probe_pkg::open_log({DIR, "/corr_req.txt"},
                                     "# seq pass first lag_first lags delay state frame flushed");
      foreach (request_text[i]) $fwrite(file, "%s %0d\n", request_text[i], request_flushed[i]);
      $fclose(file);
      $fclose(sym_file);
      $fclose(rsp_file);
    end

endmodule

// Coarse measurements and peak reports between acquisition and tracking, and the frame events
module top_meas_probe
  import hfs_pkg::*;
#(
    parameter string DIR = "acq"
) (
    input logic             clk,
    input logic             rst_n,
    input logic             coarse_valid,
    input hfs_coarse_meas_t coarse,
    input logic             peak_valid,
    input hfs_peak_t        peak,
    input logic             drift_taken,
    input hfs_drift_t       drift,
    input logic             frame_valid,
    input hfs_frame_event_t frame_event
);

  logic                           enabled;
  logic signed [ DRIFT_SUM_W-1:0] drift_re;
  logic signed [ DRIFT_SUM_W-1:0] drift_im;
  string                          header;
  int                             meas_file;
  int                             frame_file;
  int                             seq;
  logic signed [COARSE_SUM_W-1:0] sum_re;
  logic signed [COARSE_SUM_W-1:0] sum_im;
  logic signed [  CORR_ACC_W-1:0] part       [16];
  int                             move;

  initial begin
    enabled = $test$plusargs("chain");
    if (enabled) begin
      header = {
        "# seq kind last_idx pair pos pos_next early on_time late delay down",
        " re0 im0 re1 im1 nre0 nim0 nre1 nim1 ere0 eim0 ere1 eim1",
        " lre0 lim0 lre1 lim1"
      };
      meas_file = top_probe_pkg::open_log({DIR, "/trk_in.txt"}, header);
      frame_file =
          top_probe_pkg::open_log({DIR, "/frame.txt"}, "# t0 frame phase locked move discard");
    end
    seq = 0;
  end

  task automatic write_values(input bit alias_report);
    for (int a = 0; a < MAX_ANTENNAS; a++) begin
      part[2*a]      = peak.value[a].re;
      part[2*a+1]    = peak.value[a].im;
      part[4+2*a]    = peak.value_next[a].re;
      part[4+2*a+1]  = peak.value_next[a].im;
      part[8+2*a]    = peak.value_early[a].re;
      part[8+2*a+1]  = peak.value_early[a].im;
      part[12+2*a]   = peak.value_late[a].re;
      part[12+2*a+1] = peak.value_late[a].im;
    end
    if (alias_report) for (int n = 8; n < 16; n++) part[n] = 0;
    for (int n = 0; n < 16; n++) $fwrite(meas_file, " %0d", part[n]);
    $fwrite(meas_file, "\n");
  endtask

  // An alias report carries its frame and head lengths in the early and late fields
  always @(posedge clk) begin
    if (enabled && rst_n) begin
      // A drift report taken in the same cycle as a new peak or coarse measurement goes first,
      // and it carries its lock bit in the pair field
      if (drift_taken) begin
        drift_re = drift.re;
        drift_im = drift.im;
        $fwrite(meas_file, "%0d 4 %0d %0d %0d 0 0 0 0 0 0 %0d %0d", seq, drift.last_idx,
                drift.locked, drift.pos, drift_re, drift_im);
        $fwrite(meas_file, " 0 0 0 0 0 0 0 0 0 0 0 0 0 0\n");
        seq++;
      end

      if (peak_valid && peak.alias_pair) begin
        $fwrite(meas_file, "%0d 3 %0d %0d %0d %0d %0d 0 %0d 0 %0d", seq, peak.last_idx, peak.pair,
                peak.pos, peak.pos_next, peak.frame_len, peak.head_len, peak.alias_last);
        write_values(1'b1);
      end else if (peak_valid) begin
        $fwrite(meas_file, "%0d 2 %0d %0d %0d %0d %0d %0d %0d %0d 0", seq, peak.last_idx, peak.pair,
                peak.pos, peak.pos_next, peak.early, peak.on_time, peak.late, peak.distance);
        write_values(1'b0);
      end
      if (peak_valid) seq++;

      if (coarse_valid) begin
        sum_re = coarse.re;
        sum_im = coarse.im;
        $fwrite(meas_file, "%0d %0d %0d 0 0 0 0 0 0 %0d %0d %0d %0d", seq, coarse.wrap,
                coarse.last_idx, coarse.delay, coarse.down, sum_re, sum_im);
        $fwrite(meas_file, " 0 0 0 0 0 0 0 0 0 0 0 0 0 0\n");
        seq++;
      end

      if (frame_valid) begin
        move = top_probe_pkg::move_step(frame_event.move);
        $fwrite(frame_file, "%0d %0d %0d %0d %0d %0d\n", frame_event.t0, frame_event.frame,
                frame_event.phase, frame_event.locked, move, frame_event.discard);
      end
    end
  end

  final
    if (enabled) begin
      $fclose(meas_file);
      $fclose(frame_file);
    end

endmodule

// Loop configuration, symbol indices, NCO updates and skips at the tracking unit
module top_trk_probe
  import hfs_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input hfs_trk_cfg_t                  cfg,
    input logic             [TNCO_W-1:0] tnco_nominal,
    input logic                          sym_valid,
    input hfs_sym_meta_t                 sym_meta,
    input logic                          coarse_valid,
    input hfs_coarse_meas_t              coarse,
    input logic                          peak_valid,
    input hfs_peak_t                     peak,
    input logic                          drift_taken,
    input hfs_drift_t                    drift,
    input logic                          busy,
    input logic                          report_lost,
    input logic                          cnco_valid,
    input hfs_cnco_upd_t                 cnco_upd,
    input logic                          tnco_valid,
    input hfs_tnco_upd_t                 tnco_upd,
    input logic                          deadline_miss
);

  localparam int IDLE_CYCLES = 3;

  logic                        enabled;
  logic                        config_written;
  int                          sym_file;
  int                          cnco_file;
  int                          tnco_file;
  int                          miss_file;
  int                          seq;
  int                          idle;
  logic        [SYM_IDX_W-1:0] latest;
  logic signed [   CNCO_W-1:0] freq;
  logic signed [TNCO_FRAC_W:0] step;

  // Measurements in the engine or waiting for it, oldest first. A peak report yields a
  // carrier and then a timing update, every other kind a carrier update at most.
  int                          pending_seq    [$];
  logic                        pending_peak   [$];
  int unsigned                 pending_apply  [$];
  logic                        pending_carrier[$];

  // Latest drift report and carrier update, for the carrier rules of a tracking report
  logic                        drift_seen;
  logic                        drift_locked;
  logic        [SYM_IDX_W-1:0] drift_pos;
  logic                        carrier_issued;
  logic        [SYM_IDX_W-1:0] carrier_apply;

  initial begin
    enabled = $test$plusargs("chain");
    if (enabled) begin
      sym_file  = top_probe_pkg::open_log("trk/sym.txt", "# idx");
      cnco_file = top_probe_pkg::open_log("trk/cnco.txt", "# apply_at freq");
      tnco_file = top_probe_pkg::open_log("trk/tnco.txt", "# apply_at rate phase_step");
      miss_file = top_probe_pkg::open_log("trk/trk_miss.txt", "# seq kind n");
    end
    config_written = 1'b0;
    seq            = 0;
    idle           = 0;
    latest         = '0;
  end

  task automatic write_config();
    int file;
    file = $fopen("trk/trk_cfg.txt", "w");
    freq = cfg.nco_hold_freq;
    $fwrite(file, "# fine_enable timing_enable dpll_shift kp_shift ki_shift nco_hold");
    $fwrite(file, " nco_hold_freq apply_offset tnco_nominal narrow_shift narrow_after");
    $fwrite(file, " drift_enable\n");
    $fwrite(file, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", cfg.fine_enable,
            cfg.timing_enable, cfg.dpll_shift, cfg.kp_shift, cfg.ki_shift, cfg.nco_hold, freq,
            cfg.apply_offset, tnco_nominal, cfg.narrow_shift, cfg.narrow_after, cfg.drift_enable);
    $fclose(file);
  endtask

  task automatic arrive(input logic is_peak, input logic no_carrier, input int unsigned last_idx);
    pending_seq.push_back(seq);
    pending_peak.push_back(is_peak);
    pending_apply.push_back(last_idx + int'(cfg.apply_offset));
    pending_carrier.push_back(no_carrier);
    seq++;
  endtask

  // A tracking report measures the carrier only when it is paired, fresh against the latest
  // carrier update and not left to the drift reports, so otherwise its one update is timing
  function automatic logic peak_without_carrier();
    logic drift_active;
    logic stale;
    drift_active = cfg.drift_enable && drift_seen && drift_locked &&
        int'(peak.pos - drift_pos) < 8192;
    stale = carrier_issued && int'(peak.pos - carrier_apply) < 64;
    return !cfg.fine_enable || !peak.pair || drift_active || stale;
  endfunction

  task automatic retire_front(input int count);
    for (int i = 0; i < count; i++) begin
      void'(pending_seq.pop_front());
      void'(pending_peak.pop_front());
      void'(pending_apply.pop_front());
      void'(pending_carrier.pop_front());
    end
  endtask

  // The measurement that an issued update belongs to, by its apply index. Every measurement
  // ahead of it has finished without an update.
  function automatic int owner(input int unsigned apply_at, input logic timing);
    for (int i = 0; i < pending_seq.size(); i++)
    if (pending_apply[i] == apply_at && (timing ? pending_peak[i] : !pending_carrier[i])) return i;
    return -1;
  endfunction

  // A skip belongs to the measurement in the engine. One whose update would still be in time
  // at this symbol cannot be it, so it has finished without an update.
  task automatic log_miss();
    int kind;
    while (pending_seq.size() > 0 &&
           int'(pending_apply[0] - int'(latest) - 1) >= int'(UPD_LEAD_SYMS) + 2)
      retire_front(1);
    if (pending_seq.size() == 0) begin
      top_tb_pkg::score::check(1'b0, $sformatf(
                               "tracking skip at symbol %0d with no measurement pending", latest));
      $fwrite(miss_file, "%0d 0 %0d\n", seq - 1, latest);
      return;
    end
    kind = pending_peak[0] && pending_carrier[0] ? 1 : 0;
    $fwrite(miss_file, "%0d %0d %0d\n", pending_seq[0], kind, latest);
    if (pending_peak[0] && !pending_carrier[0]) pending_carrier[0] = 1'b1;
    else retire_front(1);
  endtask

  always @(posedge clk) begin
    int index;
    if (!rst_n) begin
      retire_front(pending_seq.size());
      idle           = 0;
      drift_seen     = 1'b0;
      carrier_issued = 1'b0;
    end else if (enabled) begin
      if (!config_written && sym_valid) begin
        write_config();
        config_written = 1'b1;
      end
      if (sym_valid) begin
        $fwrite(sym_file, "%0d\n", sym_meta.idx);
        latest = sym_meta.idx;
      end

      // Arrivals in the order of trk_in.txt
      if (drift_taken) begin
        arrive(1'b0, 1'b0, int'(drift.last_idx));
        drift_seen   = 1'b1;
        drift_locked = drift.locked;
        drift_pos    = drift.pos;
      end
      if (peak_valid && peak.alias_pair) arrive(1'b0, 1'b0, int'(peak.last_idx));
      if (peak_valid && !peak.alias_pair)
        arrive(cfg.timing_enable, peak_without_carrier(), int'(peak.last_idx));
      if (coarse_valid) arrive(1'b0, 1'b0, int'(coarse.last_idx));
      if (report_lost && pending_seq.size() > 1) begin
        void'(pending_seq.pop_back());
        void'(pending_peak.pop_back());
        void'(pending_apply.pop_back());
        void'(pending_carrier.pop_back());
      end

      // Carrier first, then timing
      if (cnco_valid) begin
        freq = cnco_upd.freq;
        $fwrite(cnco_file, "%0d %0d\n", cnco_upd.apply_at, freq);
        carrier_issued = 1'b1;
        carrier_apply  = cnco_upd.apply_at;
        index          = owner(int'(cnco_upd.apply_at), 1'b0);
        if (index >= 0) begin
          retire_front(index);
          if (pending_peak[0]) pending_carrier[0] = 1'b1;
          else retire_front(1);
        end
      end
      if (deadline_miss) log_miss();
      if (tnco_valid) begin
        step = tnco_upd.phase_step;
        $fwrite(tnco_file, "%0d %0d %0d\n", tnco_upd.apply_at, tnco_upd.rate, step);
        index = owner(int'(tnco_upd.apply_at), 1'b1);
        if (index >= 0) retire_front(index + 1);
      end

      // An engine idle for a few cycles holds nothing
      idle = busy || drift_taken || peak_valid || coarse_valid ? 0 : idle + 1;
      if (idle >= IDLE_CYCLES) retire_front(pending_seq.size());
    end
  end

  final
    if (enabled) begin
      $fclose(sym_file);
      $fclose(cnco_file);
      $fclose(tnco_file);
      $fclose(miss_file);
    end

endmodule

// CIR passes, beats and channel estimates at the channel-estimation unit
module top_chest_probe
  import hfs_pkg::*;
#(
    parameter hfs_cfg_t CFG = HFS_CFG_BUILD
) (
    input logic                                clk,
    input logic                                rst_n,
    input hfs_chest_cfg_t                      cfg,
    input logic             [    MARGIN_W-1:0] margin,
    input logic                                frame_valid,
    input hfs_frame_event_t                    frame_event,
    input logic                                lock_gained,
    input logic                                long_echo,
    input logic                                span_echo,
    input hfs_echo_far_t                       far_paths,
    input logic                                corr_rsp_valid,
    input hfs_corr_rsp_t                       corr_rsp,
    input hfs_acc_t         [CFG.antennas-1:0] corr_value,
    input logic                                tap_valid,
    input hfs_tap_beat_t                       tap,
    input logic                                cir_done_valid,
    input hfs_cir_done_t                       cir_done,
    input logic             [  PN_MAX_DEG-1:0] pn_taps,
    input logic                                cir_req_valid,
    input logic             [  PN_MAX_DEG-1:0] cir_req_state,
    input logic                                drift_valid,
    input logic                                drift_ready,
    input hfs_drift_t                          drift,
    input logic                                drift_lost,
    input logic                                busy
);

  localparam int A = CFG.antennas;

  logic                             enabled;
  int                               pass_file;
  int                               beat_file;
  int                               out_file;
  int                               far_file;
  int                               chips_file;
  logic           [ PN_MAX_DEG-1:0] chips_state;
  int                               seq;
  int                               out_seq;
  logic                             in_pass;
  logic                             dropped;
  logic                             previous_last;
  logic           [FRAME_IDX_W-1:0] pass_frame;
  hfs_head_mode_t                   mode;
  int                               move_open;
  int                               move_late;
  logic                             discard_open;
  logic                             discard_late;
  logic                             lock_open;
  logic                             lock_late;
  int                               step;
  string                            header;
  hfs_cir_t                         estimate;
  logic signed    [      CIR_W-1:0] tap_re;
  logic signed    [      CIR_W-1:0] tap_im;
  logic signed    [      LAG_W-1:0] lag;
  int                               drift_file;
  logic                             drift_open;
  hfs_drift_t                       drift_held;
  int                               drift_seq;
  logic signed    [DRIFT_SUM_W-1:0] drift_re;
  logic signed    [DRIFT_SUM_W-1:0] drift_im;
  longint                           drift_t0;
  longint                           frame_t0      [int];
  logic           [FRAME_IDX_W-1:0] out_frame;

  initial begin
    enabled = $test$plusargs("chain");
    if (enabled) begin
      drift_file = top_probe_pkg::open_log("chest/chest_drift.txt",
                                           "# seq locked pos last_idx re im taken t0");
      header = {
        "# seq frame degree pre post margin avg_shift thr_factor taps move",
        " discard long_echo antennas cir_taps span_echo"
      };
      for (int j = 0; j < ECHO_FAR_SLOTS; j++)
      header = {header, $sformatf(" valid%0d delay%0d", j, j)};
      header    = {header, " lock"};
      pass_file = top_probe_pkg::open_log("chest/chest_pass.txt", header);
      header    = "# seq lag";
      for (int a = 0; a < A; a++) header = {header, $sformatf(" re%0d im%0d", a, a)};
      beat_file = top_probe_pkg::open_log("chest/chest_beats.txt", header);
      header    = "# seq lag first last";
      for (int a = 0; a < A; a++) header = {header, $sformatf(" re%0d im%0d", a, a)};
      far_file   = top_probe_pkg::open_log("chest/chest_far.txt", header);
      header     = "# seq kind antenna index pos re im noise_var taps span_warn long_echo";
      out_file   = top_probe_pkg::open_log("chest/chest_out.txt", header);
      chips_file = top_probe_pkg::open_log("chest/chest_chips.txt", "# seq taps state");
    end
  end

  task automatic write_drift(input logic taken);
    drift_re = drift_held.re;
    drift_im = drift_held.im;
    $fwrite(drift_file, "%0d %0d %0d %0d %0d %0d %0d %0d\n", drift_seq, drift_held.locked,
            drift_held.pos, drift_held.last_idx, drift_re, drift_im, taken, drift_t0);
  endtask

  function automatic int clip_move(input int distance);
    return distance > 4 ? 4 : distance < -4 ? -4 : distance;
  endfunction

  task automatic write_beat(input int file, input int index);
    lag = corr_rsp.lag;
    $fwrite(file, "%0d %0d", index, lag);
    for (int a = 0; a < A; a++) top_probe_pkg::write_acc(file, corr_value[a]);
    $fwrite(file, "\n");
  endtask

  // A beat is handled before an event of the same cycle, which counts for the next pass.
  // Moves and discards from the first beat of a pass on stay for the pass after it.
  always @(posedge clk) begin
    if (!rst_n) begin
      seq           = 0;
      out_seq       = -1;
      previous_last = 1'b1;
      in_pass       = 1'b0;
      dropped       = 1'b0;
      move_open     = 0;
      move_late     = 0;
      discard_open  = 1'b0;
      discard_late  = 1'b0;
      lock_open     = 1'b0;
      lock_late     = 1'b0;
      mode          = '0;
      chips_state   = '0;
      drift_open    = 1'b0;
    end else if (enabled) begin
      // Drift reports, each against the pass whose CIR it came from. A waiting report that
      // gives way to a newer one shows as a new head position while drift_valid stays high.
      if (drift_lost) top_tb_pkg::drift_lost_pulses++;
      if (drift_valid && drift_open && drift.pos != drift_held.pos) begin
        write_drift(1'b0);
        top_tb_pkg::drift_replaced++;
        drift_open = 1'b0;
      end
      if (drift_valid && !drift_open) begin
        drift_open = 1'b1;
        drift_held = drift;
        drift_seq  = out_seq;
        drift_t0   = frame_t0.exists(int'(out_frame)) ? frame_t0[int'(out_frame)] : -1;
      end
      if (drift_valid && drift_ready) begin
        write_drift(1'b1);
        drift_open = 1'b0;
      end

      // Chip state of the CIR request behind the next pass, as the unit takes it
      if (cir_req_valid) chips_state = cir_req_state;

      if (corr_rsp_valid && corr_rsp.pass == HFS_PASS_CIR) begin
        if (!in_pass || corr_rsp.frame != pass_frame) begin
          in_pass      = 1'b1;
          pass_frame   = corr_rsp.frame;
          dropped      = busy;
          move_late    = 0;
          discard_late = 1'b0;
          lock_late    = 1'b0;
          if (!dropped) begin
            $fwrite(pass_file, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", seq,
                    corr_rsp.frame, mode.degree, mode.pre_len, mode.post_len, margin,
                    cfg.avg_shift, cfg.thr_factor, cfg.taps, move_open, discard_open, long_echo, A,
                    CFG.cir_taps, span_echo);
            for (int j = 0; j < ECHO_FAR_SLOTS; j++)
            $fwrite(pass_file, " %0d %0d", far_paths.valid[j], far_paths.delay[j]);
            $fwrite(pass_file, " %0d\n", lock_open);
            $fwrite(chips_file, "%0d %0d %0d\n", seq, pn_taps, chips_state);
          end
        end
        if (!dropped) write_beat(beat_file, seq);
        if (corr_rsp.last) begin
          in_pass = 1'b0;
          if (!dropped) begin
            move_open    = move_late;
            discard_open = discard_late;
            lock_open    = lock_late;
            out_seq      = seq;
            out_frame    = pass_frame;
            seq++;
          end
        end
      end

      // Every TRACK beat offered while idle, for the far-slot blocks of the scan. It counts
      // for the pass after the last recorded one.
      if (corr_rsp_valid) begin
        if (corr_rsp.pass == HFS_PASS_TRACK && !busy) begin
          lag = corr_rsp.lag;
          $fwrite(far_file, "%0d %0d %0d %0d", seq - 1, lag, previous_last, corr_rsp.last);
          for (int a = 0; a < A; a++) top_probe_pkg::write_acc(far_file, corr_value[a]);
          $fwrite(far_file, "\n");
        end
        previous_last = corr_rsp.last;
      end

      if (frame_valid) begin
        frame_t0[int'(frame_event.frame)] = longint'(frame_event.t0);
        mode                              = frame_event.mode;
        step                              = top_probe_pkg::move_step(frame_event.move);
        move_open                         = clip_move(move_open + step);
        move_late                         = clip_move(move_late + step);
        discard_open                      = discard_open || frame_event.discard;
        discard_late                      = discard_late || frame_event.discard;
      end
      if (lock_gained) begin
        lock_open = 1'b1;
        lock_late = 1'b1;
      end

      if (tap_valid) begin
        estimate = tap.tap.value;
        tap_re   = estimate.re;
        tap_im   = estimate.im;
        lag      = tap.tap.pos;
        $fwrite(out_file, "%0d 0 %0d %0d %0d %0d %0d 0 0 0 0\n", out_seq, tap.antenna, tap.index,
                lag, tap_re, tap_im);
      end
      if (cir_done_valid)
        $fwrite(
            out_file,
            "%0d 1 %0d 0 0 0 0 %0d %0d %0d %0d\n",
            out_seq,
            cir_done.antenna,
            cir_done.noise_var,
            cir_done.taps,
            cir_done.span_warn,
            cir_done.long_echo
        );
    end
  end

  final
    if (enabled) begin
      $fclose(pass_file);
      $fclose(beat_file);
      $fclose(out_file);
      $fclose(far_file);
      $fclose(chips_file);
      $fclose(drift_file);
    end

endmodule

// PN-removal jobs: the request, the table states and taps it read, the store before and after
module top_pnr_probe
  import hfs_pkg::*;
#(
    parameter hfs_cfg_t CFG = HFS_CFG_BUILD
) (
    input logic                      clk,
    input logic                      rst_n,
    input hfs_acq_cfg_t              cfg,
    input logic                      req_valid,
    input logic                      req_ready,
    input hfs_pnr_req_t              req,
    input logic                      rsp_valid,
    input hfs_mem_req_t              mem,
    input logic         [MEM_DW-1:0] mem_rdata,
    input logic                      tap_rd_valid,
    input hfs_tap_rd_t               tap_rd,
    input hfs_tap_t                  tap_rd_data,
    input hfs_tbl_rd_t               tbl_rd,
    input hfs_tbl_rsp_t              tbl_rsp
);

  logic                           enabled;
  string                          header;
  int                             job_file;
  int                             tap_file;
  int                             in_file;
  int                             out_file;
  int                             seq;
  logic                           running;
  hfs_pnr_req_t                   job;
  logic         [     MEM_DW-1:0] store_in   [STORE_ROWS];
  logic         [     MEM_DW-1:0] store_out  [STORE_ROWS];
  logic                           read_seen  [STORE_ROWS];
  logic                           written    [STORE_ROWS];
  hfs_tap_t                       taps       [         2] [MAX_CIR_TAPS];
  logic                           tap_seen   [         2] [MAX_CIR_TAPS];
  logic         [ JOB_RD_LAT-1:0] read_valid;
  logic         [     MEM_AW-1:0] read_addr  [JOB_RD_LAT];
  logic         [ TAP_RD_LAT-1:0] tap_valid;
  hfs_tap_rd_t                    tap_request[TAP_RD_LAT];
  logic         [PHASE_IDX_W-1:0] last_index;
  logic         [ PN_MAX_DEG-1:0] state_this;
  logic         [ PN_MAX_DEG-1:0] state_next;
  logic signed  [       IQ_W-1:0] part_re;
  logic signed  [       IQ_W-1:0] part_im;
  logic signed  [      LAG_W-1:0] position;
  logic signed  [      CIR_W-1:0] tap_re;
  logic signed  [      CIR_W-1:0] tap_im;

  initial begin
    enabled = $test$plusargs("chain");
    if (enabled) begin
      header = {
        "# seq frame antenna degree pre post margin pn_taps state_this", " state_next cir_taps"
      };
      job_file = top_probe_pkg::open_log("pnr/pnr_job.txt", header);
      tap_file = top_probe_pkg::open_log("pnr/pnr_taps.txt", "# seq next index pos re im");
      in_file = top_probe_pkg::open_log("pnr/pnr_store_in.txt", "# seq row re im");
      out_file = top_probe_pkg::open_log("pnr/pnr_store_out.txt", "# seq row re im");
    end
    seq     = 0;
    running = 1'b0;
  end

  // Rows the job never reads are not visible at the port, so they are
  // written as 0 before and after; a row written without a read keeps 0 as
  // its input and shows up as a mismatch. Every store row is written, because
  // the passes of a long echo reach past the head that follows the body.
  task automatic write_job();
    $fwrite(job_file, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", seq, job.frame, job.antenna,
            job.mode.degree, job.mode.pre_len, job.mode.post_len, job.margin, cfg.pn_taps,
            state_this, state_next, CFG.cir_taps);
    for (int next = 0; next < 2; next++)
      for (int index = 0; index < int'(CFG.cir_taps); index++)
        if (tap_seen[next][index]) begin
          position = taps[next][index].pos;
          tap_re   = taps[next][index].value.re;
          tap_im   = taps[next][index].value.im;
          $fwrite(tap_file, "%0d %0d %0d %0d %0d %0d\n", seq, next, index, position, tap_re,
                  tap_im);
        end
    for (int row = 0; row < int'(STORE_ROWS); row++) begin
      if (!read_seen[row]) store_in[row] = '0;
      if (!written[row]) store_out[row] = store_in[row];
      part_re = store_in[row][15:0];
      part_im = store_in[row][31:16];
      $fwrite(in_file, "%0d %0d %0d %0d\n", seq, row, part_re, part_im);
      part_re = store_out[row][15:0];
      part_im = store_out[row][31:16];
      $fwrite(out_file, "%0d %0d %0d %0d\n", seq, row, part_re, part_im);
    end
  endtask

  // A table state counts once its index has been presented for two cycles, so
  // a registered table read is taken as well as a combinational one.
  always @(posedge clk) begin
    if (!rst_n) begin
      running = 1'b0;
      read_valid <= '0;
      tap_valid  <= '0;
    end else if (enabled) begin
      if (req_valid && req_ready) begin
        job     = req;
        running = 1'b1;
        for (int row = 0; row < int'(STORE_ROWS); row++) begin
          read_seen[row] = 1'b0;
          written[row]   = 1'b0;
        end
        for (int next = 0; next < 2; next++)
        for (int index = 0; index < int'(MAX_CIR_TAPS); index++) tap_seen[next][index] = 1'b0;
        state_this = '0;
        state_next = '0;
      end
      if (running && tbl_rd.index == last_index) begin
        if (tbl_rd.index == job.phase_this) state_this = tbl_rsp.state;
        if (tbl_rd.index == job.phase_next) state_next = tbl_rsp.state;
      end
      last_index = tbl_rd.index;

      read_valid[0] <= running && mem.en && !mem.we;
      read_addr[0]  <= mem.addr;
      for (int s = 1; s < JOB_RD_LAT; s++) begin
        read_valid[s] <= read_valid[s-1];
        read_addr[s]  <= read_addr[s-1];
      end
      if (read_valid[JOB_RD_LAT-1] && int'(read_addr[JOB_RD_LAT-1]) < int'(STORE_ROWS) &&
          !read_seen[read_addr[JOB_RD_LAT-1]] && !written[read_addr[JOB_RD_LAT-1]]) begin
        read_seen[read_addr[JOB_RD_LAT-1]] = 1'b1;
        store_in[read_addr[JOB_RD_LAT-1]]  = mem_rdata;
      end
      if (running && mem.en && mem.we && int'(mem.addr) < int'(STORE_ROWS)) begin
        written[mem.addr]   = 1'b1;
        store_out[mem.addr] = mem.wdata;
      end

      tap_valid[0]   <= running && tap_rd_valid;
      tap_request[0] <= tap_rd;
      for (int s = 1; s < TAP_RD_LAT; s++) begin
        tap_valid[s]   <= tap_valid[s-1];
        tap_request[s] <= tap_request[s-1];
      end
      if (tap_valid[TAP_RD_LAT-1] && int'(tap_request[TAP_RD_LAT-1].index) < int'(MAX_CIR_TAPS) &&
          !tap_seen[tap_request[TAP_RD_LAT-1].next][tap_request[TAP_RD_LAT-1].index]) begin
        tap_seen[tap_request[TAP_RD_LAT-1].next][tap_request[TAP_RD_LAT-1].index] = 1'b1;
        taps[tap_request[TAP_RD_LAT-1].next][tap_request[TAP_RD_LAT-1].index]     = tap_rd_data;
      end

      if (running && rsp_valid) begin
        write_job();
        seq++;
        running = 1'b0;
      end
    end
  end

  final
    if (enabled) begin
      $fclose(job_file);
      $fclose(tap_file);
      $fclose(in_file);
      $fclose(out_file);
    end

endmodule

// Accepted output beats at the scheduler
module top_axis_probe
  import hfs_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           tvalid,
    input logic           tready,
    input hfs_axis_data_t tdata,
    input hfs_axis_user_t tuser,
    input logic           tlast
);

  logic                        enabled;
  int                          file;
  longint unsigned             cycle;
  hfs_axis_data_t              beat;
  logic signed     [ IQ_W-1:0] part_i;
  logic signed     [ IQ_W-1:0] part_q;
  logic signed     [EXP_W-1:0] exponent;

  initial begin
    enabled = $test$plusargs("chain");
    if (enabled) begin
      file = top_probe_pkg::open_log("sched/sched_axis.txt",
                                     "# cycle frame phase start last exponent csi q i");
    end
    cycle = 0;
  end

  always @(posedge clk) begin
    cycle++;
    if (enabled && rst_n && tvalid && tready) begin
      beat     = tdata;
      part_i   = beat.i;
      part_q   = beat.q;
      exponent = beat.exponent;
      $fwrite(file, "%0d %0d %0d %0d %0d %0d %0d %0d %0d\n", cycle, tuser.frame, tuser.phase,
              tuser.start, tlast, exponent, beat.csi, part_q, part_i);
    end
  end

  final if (enabled) $fclose(file);

endmodule

// Front-end samples and gain per ADC cycle, and the words the core popped
module top_fe_probe
  import hfs_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input hfs_adc_t                   adc,
    input logic           [AGC_W-1:0] agc_gain,
    input logic                       core_clk,
    input logic                       core_rst_n,
    input hfs_fe_cfg_t                cfg,
    input hfs_fe_cfg_t                cfg_adc,
    input logic                       iq_hold_adc,
    input logic                       fifo_rvalid,
    input logic                       fifo_rready,
    input hfs_fifo_word_t             fifo_rdata
);

  logic                       enabled;
  string                      header;
  int                         adc_file;
  int                         pop_file;
  int                         cfg_file;
  logic                       have_cfg;
  hfs_fe_cfg_t                last_cfg;
  longint                     n;
  longint                     pops;
  hfs_fifo_word_t             word;
  logic signed    [ADC_W-1:0] part_re;
  logic signed    [ADC_W-1:0] part_im;

  // Antenna index from the instance path, so each front end has its own files
  string                      antenna;

  initial begin
    string path;
    enabled = $test$plusargs("chain");
    path    = $sformatf("%m");
    antenna = "0";
    for (int c = 0; c + 5 < path.len(); c++) begin
      if (path.substr(c, c + 4) == "g_fe[") antenna = path.substr(c + 5, c + 5);
    end
    if (enabled) begin
      header = {
        "# n adc_re adc_im gain_before dc_shift_before agc_enable_before",
        " agc_target_before agc_attack_before agc_settle_before agc_init_before",
        " iq_enable_before iq_step_before iq_hold_before"
      };
      adc_file = top_probe_pkg::open_log({"fe", antenna, "/fe_adc.txt"}, header);
      pop_file = top_probe_pkg::open_log({"fe", antenna, "/fe_pop.txt"}, "# p re im brk");
      cfg_file = top_probe_pkg::open_log({"links/cfg_fe.fe", antenna, ".txt"}, "# time value");
    end
    have_cfg = 1'b0;
    n        = 0;
    pops     = 0;
  end

  // The gain word and the configuration in force (cfg_adc) seen on an edge are
  // those of the cycle before it
  always @(posedge clk) begin
    if (!rst_n) begin
      n = 0;
    end else if (enabled) begin
      part_re = adc.re;
      part_im = adc.im;
      $fwrite(adc_file, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", n, part_re,
              part_im, agc_gain, cfg_adc.dc_shift, cfg_adc.agc_enable, cfg_adc.agc_target,
              cfg_adc.agc_attack_shift, cfg_adc.agc_settle_shift, cfg_adc.agc_init,
              cfg_adc.iq_enable, cfg_adc.iq_step_shift, iq_hold_adc);
      n++;
    end
  end

  // Configuration end of the connection from hfs_regs, written as the connection probes write
  always @(posedge core_clk) begin
    if (enabled && core_rst_n) begin
      if (!have_cfg || cfg != last_cfg) $fwrite(cfg_file, "%0d %h\n", $time, cfg);
      have_cfg = 1'b1;
      last_cfg = cfg;
    end else begin
      have_cfg = 1'b0;
    end
  end

  always @(posedge core_clk) begin
    if (enabled && core_rst_n && fifo_rvalid && fifo_rready) begin
      word    = fifo_rdata;
      part_re = word.iq.re;
      part_im = word.iq.im;
      $fwrite(pop_file, "%0d %0d %0d %0d\n", pops, part_re, part_im, word.brk);
      pops++;
    end
  end

  final
    if (enabled) begin
      $fclose(adc_file);
      $fclose(pop_file);
      $fclose(cfg_file);
    end

endmodule

// Frame-store rows as the writer puts them, for the buffer check of the chain
module top_store_probe
  import hfs_pkg::*;
#(
    parameter hfs_cfg_t CFG = HFS_CFG_BUILD
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input hfs_mem_req_t [CFG.antennas-1:0][            1:0] writer_req,
    input logic         [             1:0][FRAME_IDX_W-1:0] slot_frame
);

  logic                   enabled;
  int                     file;
  hfs_cplx_t              word;
  logic signed [IQ_W-1:0] part_re;
  logic signed [IQ_W-1:0] part_im;
  int                     frame;

  initial begin
    enabled = $test$plusargs("chain");
    if (enabled) begin
      file = top_probe_pkg::open_log("sched/store_rows.txt", "# frame antenna row re im");
    end
  end

  always @(posedge clk) begin
    if (enabled && rst_n) begin
      for (int a = 0; a < int'(CFG.antennas); a++) begin
        for (int s = 0; s < 2; s++) begin
          if (writer_req[a][s].en && writer_req[a][s].we) begin
            word    = hfs_cplx_t'(writer_req[a][s].wdata);
            part_re = word.re;
            part_im = word.im;
            frame   = int'(slot_frame[s]);
            $fwrite(file, "%0d %0d %0d %0d %0d\n", frame, a, writer_req[a][s].addr, part_re,
                    part_im);
          end
        end
      end
    end
  end

  final if (enabled) $fclose(file);

endmodule

// Busy cycles of one shared resource (a RAM port, the correlator, a job unit) in each window
// from a locked head to the next head, when that head is locked too
module top_busy_probe (
    input logic clk,
    input logic rst_n,
    input logic busy
);

  logic            enabled;
  string           name;
  longint unsigned count;
  longint unsigned cycles;
  int unsigned     events_before;
  int unsigned     locked_before;
  logic            open;

  initial begin
    enabled       = $test$plusargs("occupancy");
    name          = $sformatf("%m");
    count         = 0;
    cycles        = 0;
    events_before = 0;
    locked_before = 0;
    open          = 1'b0;
  end

  always @(posedge clk) begin
    if (enabled) begin
      if (top_tb_pkg::events_seen != events_before) begin
        if (open && top_tb_pkg::locked_events != locked_before) begin
          if (!top_busy_pkg::busy_max.exists(name)) begin
            top_busy_pkg::busy_max[name] = 0;
            top_busy_pkg::busy_sum[name] = 0;
            top_busy_pkg::windows[name]  = 0;
          end
          if (count > top_busy_pkg::busy_max[name]) top_busy_pkg::busy_max[name] = count;
          top_busy_pkg::busy_sum[name] += count;
          top_busy_pkg::windows[name]++;
          if (cycles > top_busy_pkg::window_max) top_busy_pkg::window_max = cycles;
        end
        open          = top_tb_pkg::locked_events != locked_before;
        events_before = top_tb_pkg::events_seen;
        locked_before = top_tb_pkg::locked_events;
        count         = 0;
        cycles        = 0;
      end
      cycles++;
      if (rst_n && busy) count++;
    end
  end

endmodule

// Cycles from the acceptance of each job to its response
module top_job_probe (
    input logic clk,
    input logic rst_n,
    input logic req_taken,
    input logic rsp_valid
);

  logic            enabled;
  logic            running;
  string           name;
  longint unsigned cycles;

  initial begin
    enabled = $test$plusargs("occupancy");
    name    = $sformatf("%m");
    running = 1'b0;
    cycles  = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      running = 1'b0;
    end else if (enabled) begin
      if (running) cycles++;
      if (running && rsp_valid) begin
        if (!top_busy_pkg::job_max.exists(name)) begin
          top_busy_pkg::job_max[name] = 0;
          top_busy_pkg::jobs[name]    = 0;
        end
        if (cycles > top_busy_pkg::job_max[name]) top_busy_pkg::job_max[name] = cycles;
        top_busy_pkg::jobs[name]++;
        running = 1'b0;
      end
      if (req_taken) begin
        running = 1'b1;
        cycles  = 0;
      end
    end
  end

endmodule

// Tap count of every channel estimate once the acquisition has locked
module top_tap_count_probe
  import hfs_pkg::*;
#(
    parameter hfs_cfg_t CFG = HFS_CFG_BUILD
) (
    input logic          clk,
    input logic          rst_n,
    input logic          cir_done_valid,
    input hfs_cir_done_t cir_done
);

  logic enabled;

  initial enabled = $test$plusargs("occupancy");

  always @(posedge clk) begin
    if (enabled && rst_n && cir_done_valid && top_tb_pkg::locked_events > 0) begin
      top_busy_pkg::cir_heads++;
      if (int'(cir_done.taps) == int'(CFG.cir_taps)) top_busy_pkg::cir_full++;
    end
  end

endmodule

// Frame k goes into store k mod 2 with its first row, t0 + G - m, and frees it with its
// equalizer response. The slack of a frame is the time from the release by the frame before
// it in that store to its own first row.
module top_store_reuse_probe
  import hfs_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic             [   MARGIN_W-1:0] margin,
    input logic                               frame_valid,
    input hfs_frame_event_t                   frame,
    input logic                               sym_valid,
    input hfs_sym_meta_t                      sym_meta,
    input logic                               eq_rsp_valid,
    input logic             [FRAME_IDX_W-1:0] eq_frame
);

  logic                              enabled;
  longint unsigned                   cycle;
  logic            [  SYM_IDX_W-1:0] first_row  [$];
  logic            [FRAME_IDX_W-1:0] first_frame[$];
  logic                              held       [2];
  logic            [FRAME_IDX_W-1:0] holder     [2];
  longint unsigned                   released   [2];
  logic                              ever_used  [2];
  int                                store;
  int                                head_len;

  initial begin
    enabled = $test$plusargs("occupancy");
    cycle   = 0;
    for (int s = 0; s < 2; s++) begin
      held[s]      = 1'b0;
      ever_used[s] = 1'b0;
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      first_row.delete();
      first_frame.delete();
      for (int s = 0; s < 2; s++) begin
        held[s]      = 1'b0;
        ever_used[s] = 1'b0;
      end
    end else if (enabled) begin
      if (eq_rsp_valid) begin
        store = int'(eq_frame[0]);
        if (held[store] && holder[store] == eq_frame) begin
          held[store]     = 1'b0;
          released[store] = cycle;
        end
      end

      // A symbol beat in the cycle of the release finds the store held
      if (sym_valid && first_row.size() > 0 && sym_meta.idx == first_row[0]) begin
        store = int'(first_frame[0][0]);
        if (held[store]) begin
          top_busy_pkg::reuse_late++;
          $display(
              "OCCUPANCY: frame %0d reached its first row with store %0d still held by frame %0d",
              first_frame[0], store, holder[store]);
        end else if (ever_used[store]) begin
          top_busy_pkg::reuse_frames++;
          if (top_busy_pkg::reuse_slack < 0 ||
              longint'(cycle - released[store]) < top_busy_pkg::reuse_slack)
            top_busy_pkg::reuse_slack = longint'(cycle - released[store]);
        end
        held[store]      = 1'b1;
        ever_used[store] = 1'b1;
        holder[store]    = first_frame[0];
        void'(first_row.pop_front());
        void'(first_frame.pop_front());
      end

      if (frame_valid && frame.locked && !frame.discard) begin
        head_len = top_probe_pkg::head_length(frame.mode);
        first_row.push_back(frame.t0 + SYM_IDX_W'(head_len) - SYM_IDX_W'(margin));
        first_frame.push_back(frame.frame);
      end
    end
  end

endmodule

// The busiest shared resource against the frame budget of 213,333 core cycles
module top_busy_report;

  localparam longint unsigned FRAME_BUDGET = 213333;
  localparam int REQUIRED = 3;
  localparam string REQUIRED_NAME[REQUIRED] = '{"corr_busy", "fft_busy", "u_store.port_busy"};

  logic            enabled;
  string           busiest;
  longint unsigned most;
  int unsigned     least_windows;
  int              found         [REQUIRED];
  string           missing;
  logic            share_given;
  int              pnr_share;
  string           over_share;
  logic            full_wanted;

  function automatic logic contains(input string text, input string part);
    for (int i = 0; i + part.len() <= text.len(); i++) begin
      if (text.substr(i, i + part.len() - 1) == part) return 1'b1;
    end
    return 1'b0;
  endfunction

  initial begin
    enabled     = $test$plusargs("occupancy");
    share_given = $value$plusargs("pnr_share=%d", pnr_share);
    full_wanted = $test$plusargs("full_taps");
    over_share  = "";
  end

  final begin
    if (enabled) begin
      most          = 0;
      busiest       = "";
      least_windows = 0;
      missing       = "";
      for (int r = 0; r < REQUIRED; r++) found[r] = 0;
      foreach (top_busy_pkg::busy_max[name]) begin
        $display("OCCUPANCY: %s windows %0d max %0d mean %0d", name, top_busy_pkg::windows[name],
                 top_busy_pkg::busy_max[name],
                 top_busy_pkg::busy_sum[name] / longint'(top_busy_pkg::windows[name]));
        for (int r = 0; r < REQUIRED; r++) if (contains(name, REQUIRED_NAME[r])) found[r]++;
        if (least_windows == 0 || top_busy_pkg::windows[name] < least_windows) begin
          least_windows = top_busy_pkg::windows[name];
        end
        if (top_busy_pkg::busy_max[name] > most) begin
          most    = top_busy_pkg::busy_max[name];
          busiest = name;
        end
      end
      for (int r = 0; r < REQUIRED; r++)
      if (found[r] == 0) missing = {missing, " ", REQUIRED_NAME[r]};
      $display(
          "OCCUPANCY: busiest %s, %0d busy cycles in a frame window of at most %0d, budget %0d",
          busiest, most, top_busy_pkg::window_max, FRAME_BUDGET);
      foreach (top_busy_pkg::job_max[name]) begin
        $display("OCCUPANCY: %s jobs %0d longest %0d cycles%s", name, top_busy_pkg::jobs[name],
                 top_busy_pkg::job_max[name], share_given ? $sformatf(" (share %0d)", pnr_share)
                 : "");
        if (share_given && top_busy_pkg::job_max[name] > longint'(pnr_share))
          over_share = {over_share, " ", name};
      end
      $display("OCCUPANCY: store reuse of %0d frames, least slack %0d cycles, %0d frames late",
               top_busy_pkg::reuse_frames, top_busy_pkg::reuse_slack, top_busy_pkg::reuse_late);
      $display("OCCUPANCY: %0d of %0d channel estimates after lock with a full tap list",
               top_busy_pkg::cir_full, top_busy_pkg::cir_heads);
      if (top_busy_pkg::reuse_late > 0)
        $display(
            "RESULT: FAIL occupancy: %0d frames found their store still held",
            top_busy_pkg::reuse_late
        );
      if (top_busy_pkg::reuse_frames < 2)
        $display(
            "RESULT: FAIL occupancy: store reuse measured on %0d frames", top_busy_pkg::reuse_frames
        );
      if (over_share != "")
        $display(
            "RESULT: FAIL occupancy: a job longer than its share of %0d cycles:%s",
            pnr_share,
            over_share
        );
      if (share_given && top_busy_pkg::job_max.size() == 0)
        $display("RESULT: FAIL occupancy: no job measured against the share");
      if (full_wanted && (top_busy_pkg::cir_heads == 0 ||
                          top_busy_pkg::cir_full != top_busy_pkg::cir_heads))
        $display(
            "RESULT: FAIL occupancy: %0d of %0d channel estimates with a full tap list",
            top_busy_pkg::cir_full,
            top_busy_pkg::cir_heads
        );
      if (missing != "") begin
        $display("RESULT: FAIL occupancy: no probe measured%s", missing);
      end else if (least_windows < 2) begin
        $display("RESULT: FAIL occupancy: fewer than two locked frame windows measured");
      end else if (most > FRAME_BUDGET) begin
        $display("RESULT: FAIL occupancy: %s busy %0d cycles in a frame, budget %0d", busiest,
                 most, FRAME_BUDGET);
      end else begin
        $display("RESULT: PASS occupancy: %s busy %0d cycles in a frame, budget %0d", busiest,
                 most, FRAME_BUDGET);
      end
    end
  end

endmodule

// Acquisition states around mode commits and exits from lock
module top_state_probe
  import hfs_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            mode_commit,
    input logic            lock_lost,
    input hfs_acq_status_t status
);

  localparam int AFTER_CYCLES = 8;

  hfs_acq_state_e previous;
  int             since_commit;

  always @(posedge clk) begin
    if (!rst_n) begin
      previous     = HFS_ACQ_SETTLE;
      since_commit = -1;
    end else begin
      if (lock_lost) top_tb_pkg::lock_lost_pulses++;

      if (mode_commit) begin
        top_tb_pkg::mode_commits++;
        top_tb_pkg::mode_commit_before = int'(status.state);
        top_tb_pkg::mode_commit_after  = -1;
        since_commit                   = 0;
      end else if (since_commit >= 0) begin
        since_commit++;
        if (since_commit == AFTER_CYCLES) begin
          top_tb_pkg::mode_commit_after = int'(status.state);
          since_commit                  = -1;
        end
      end

      if (previous == HFS_ACQ_LOCKED && status.state != HFS_ACQ_LOCKED) begin
        top_tb_pkg::lock_exit_count++;
        top_tb_pkg::lock_exit_state   = int'(status.state);
        top_tb_pkg::coarse_since_exit = 1'b0;
        top_tb_pkg::settle_since_exit = 1'b0;
      end
      if (status.state == HFS_ACQ_COARSE1 || status.state == HFS_ACQ_COARSE2)
        top_tb_pkg::coarse_since_exit = 1'b1;
      if (status.state == HFS_ACQ_SETTLE) top_tb_pkg::settle_since_exit = 1'b1;
      if (status.state == HFS_ACQ_SETTLE && previous != HFS_ACQ_SETTLE) begin
        top_tb_pkg::settle_entries++;
        top_tb_pkg::settle_from = int'(previous);
      end
      previous = status.state;
    end
  end

endmodule

// Peak reports dropped by the tracking unit
module top_report_probe (
    input logic clk,
    input logic rst_n,
    input logic report_lost
);

  always @(posedge clk) begin
    if (!rst_n) begin
      top_tb_pkg::report_lost_pulses   = 0;
      top_tb_pkg::report_lost_at_clear = 0;
    end else if (report_lost) begin
      top_tb_pkg::report_lost_pulses++;
    end
  end

endmodule

// Carrier updates at the tracking unit's output, each sorted as a drift update, a frame-rate
// alias move or another kind. It counts the closing alias reports and drift reports that reach
// the tracking unit while an update of the other kind waits in the carrier NCO, and every
// update that reaches the NCO before the one ahead of it has applied (logged with +cnco_log).
module top_cnco_probe
  import hfs_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input hfs_trk_cfg_t  cfg,
    input logic          sym_valid,
    input hfs_sym_meta_t sym_meta,
    input logic          peak_valid,
    input hfs_peak_t     peak,
    input logic          drift_taken,
    input hfs_drift_t    drift,
    input logic          cnco_valid,
    input hfs_cnco_upd_t cnco_upd
);

  localparam int DRIFT_KEPT = 4;

  logic                                   enabled;
  int                                     file;
  longint unsigned                        cycle;
  logic                   [SYM_IDX_W-1:0] latest;
  logic                                   have_update;
  top_tb_pkg::cnco_kind_e                 pending_kind;
  logic                   [SYM_IDX_W-1:0] pending_apply;
  logic                   [   CNCO_W-1:0] word;
  logic                                   alias_open;
  int                                     frame_len;
  logic                   [SYM_IDX_W-1:0] drift_apply   [DRIFT_KEPT];
  logic                                   drift_apply_ok[DRIFT_KEPT];
  int                                     drift_next;
  longint unsigned                        drift_cycle;
  logic                   [SYM_IDX_W-1:0] drift_symbol;
  longint unsigned                        move_cycle;
  logic                   [SYM_IDX_W-1:0] move_symbol;

  initial begin
    enabled = $test$plusargs("cnco_log");
    if (enabled)
      file = top_probe_pkg::open_log(
          "top_cnco.txt", "# cycle latest apply_at freq kind waiting waiting_kind waiting_apply"
      );
    cycle = 0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic logic waiting(input top_tb_pkg::cnco_kind_e kind);
    return have_update && pending_kind == kind && $signed(pending_apply - latest) > 0;
  endfunction

  function automatic top_tb_pkg::cnco_kind_e sort_update();
    logic signed [CNCO_W-1:0] change;
    longint                   size;
    for (int k = 0; k < DRIFT_KEPT; k++)
    if (drift_apply_ok[k] && drift_apply[k] == cnco_upd.apply_at) begin
      drift_apply_ok[k] = 1'b0;
      return top_tb_pkg::CNCO_DRIFT;
    end
    change = cnco_upd.freq - word;
    size   = change < 0 ? -longint'(change) : longint'(change);
    if (alias_open && frame_len > 0 && size >= (longint'(1) << 30) / frame_len) begin
      alias_open = 1'b0;
      return top_tb_pkg::CNCO_MOVE;
    end
    return top_tb_pkg::CNCO_OTHER;
  endfunction

  // Closest move and drift update, the later one against the earlier
  task automatic measure_gap(input top_tb_pkg::cnco_kind_e kind);
    longint unsigned cycles;
    int              symbols;
    if (kind == top_tb_pkg::CNCO_DRIFT && move_cycle != 0) begin
      cycles  = cycle - move_cycle;
      symbols = int'(latest - move_symbol);
    end else if (kind == top_tb_pkg::CNCO_MOVE && drift_cycle != 0) begin
      cycles  = cycle - drift_cycle;
      symbols = int'(latest - drift_symbol);
    end else begin
      return;
    end
    if (top_tb_pkg::cnco_gap_cycles < 0 || longint'(cycles) < top_tb_pkg::cnco_gap_cycles) begin
      top_tb_pkg::cnco_gap_cycles  = longint'(cycles);
      top_tb_pkg::cnco_gap_symbols = symbols;
    end
  endtask

  always @(posedge clk) begin
    top_tb_pkg::cnco_kind_e              kind;
    logic                                overwrite;
    logic signed            [CNCO_W-1:0] freq;
    if (!rst_n) begin
      have_update = 1'b0;
      alias_open  = 1'b0;
      frame_len   = 0;
      word        = '0;
      drift_next  = 0;
      drift_cycle = 0;
      move_cycle  = 0;
      for (int k = 0; k < DRIFT_KEPT; k++) drift_apply_ok[k] = 1'b0;
    end else begin
      if (sym_valid) latest = sym_meta.idx;

      // Reports that find an update of the other kind waiting
      if (drift_taken && drift.locked) begin
        drift_apply[drift_next]    = drift.last_idx + SYM_IDX_W'(cfg.apply_offset);
        drift_apply_ok[drift_next] = 1'b1;
        drift_next                 = (drift_next + 1) % DRIFT_KEPT;
        if (waiting(top_tb_pkg::CNCO_MOVE)) begin
          top_tb_pkg::cnco_collisions++;
          $display(
              "TOP-CNCO: drift report at cycle %0d (symbol %0d) while the move for symbol %0d waits",
              cycle, latest, pending_apply);
        end
      end
      if (peak_valid && peak.alias_pair && peak.alias_last) begin
        alias_open = 1'b1;
        frame_len  = int'(peak.frame_len);
        if (waiting(top_tb_pkg::CNCO_DRIFT)) begin
          top_tb_pkg::cnco_collisions++;
          $display(
              "TOP-CNCO: closing alias report at cycle %0d (symbol %0d) while the drift update for symbol %0d waits",
              cycle, latest, pending_apply);
        end
      end

      if (cnco_valid) begin
        kind      = sort_update();
        overwrite = have_update && $signed(pending_apply - latest) > 0;
        freq      = cnco_upd.freq;
        if (kind == top_tb_pkg::CNCO_DRIFT) top_tb_pkg::cnco_drifts++;
        if (kind == top_tb_pkg::CNCO_MOVE) top_tb_pkg::cnco_moves++;
        measure_gap(kind);
        if (kind == top_tb_pkg::CNCO_DRIFT) begin
          drift_cycle  = cycle;
          drift_symbol = latest;
        end
        if (kind == top_tb_pkg::CNCO_MOVE) begin
          move_cycle  = cycle;
          move_symbol = latest;
        end
        if (overwrite) begin
          top_tb_pkg::cnco_overwrites++;
          $display(
              "TOP-CNCO: %s update for symbol %0d at cycle %0d (symbol %0d) while the %s update for symbol %0d waits",
              kind.name(), cnco_upd.apply_at, cycle, latest, pending_kind.name(), pending_apply);
        end
        if (enabled)
          $fwrite(
              file,
              "%0d %0d %0d %0d %0d %0d %0d %0d\n",
              cycle,
              latest,
              cnco_upd.apply_at,
              freq,
              kind,
              overwrite,
              pending_kind,
              pending_apply
          );
        have_update   = 1'b1;
        pending_kind  = kind;
        pending_apply = cnco_upd.apply_at;
        word          = cnco_upd.freq;
      end
    end
  end

  final if (enabled) $fclose(file);

endmodule

// True delays that the long-echo scan publishes, as the channel estimate takes them
module top_far_probe
  import hfs_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input hfs_echo_far_t far_paths
);

  int              file;
  longint unsigned cycle;
  hfs_echo_far_t   previous;

  // Cycles counted as in top_events.txt, so the evaluation can order the two
  initial begin
    cycle    = 0;
    previous = '0;
    file     = top_probe_pkg::open_log("top_far.txt", "# cycle valid delay0 delay1 delay2 delay3");
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    int count;
    if (rst_n) begin
      count = 0;
      for (int j = 0; j < ECHO_FAR_SLOTS; j++) if (far_paths.valid[j]) count++;
      if (count > top_tb_pkg::far_most) begin
        top_tb_pkg::far_most = count;
        for (int j = 0; j < ECHO_FAR_SLOTS; j++)
        top_tb_pkg::far_delay[j] = far_paths.valid[j] ? int'(far_paths.delay[j]) : -1;
      end
    end
    if (far_paths != previous) begin
      $fwrite(file, "%0d %0d", cycle, far_paths.valid);
      for (int j = 0; j < ECHO_FAR_SLOTS; j++)
      $fwrite(file, " %0d", far_paths.valid[j] ? int'(far_paths.delay[j]) : -1);
      $fwrite(file, "\n");
      previous = far_paths;
    end
  end

  final $fclose(file);

endmodule
