// Boundary probes of the top-level testbench, bound into the units by module name

module top_acq_probe
  import hfs_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             frame_valid,
    input hfs_frame_event_t frame_event
);

  int                                file;
  longint unsigned                   cycle;
  logic                              have_previous;
  logic                              previous_locked;
  logic            [  SYM_IDX_W-1:0] previous_t0;
  int                                spacing;
  int                                frame_len;
  int                                move;
  logic            [  SYM_IDX_W-1:0] t0;
  logic            [FRAME_IDX_W-1:0] frame;
  logic            [PHASE_IDX_W-1:0] phase;

  initial begin
    cycle = 0;
    file  = $fopen("top_events.txt", "w");
    $fwrite(file, "# cycle t0 frame phase locked move discard spacing\n");
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Spacing of locked heads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_previous   <= 1'b0;
      previous_locked <= 1'b0;
      previous_t0     <= '0;
    end else if (frame_valid) begin
      frame_len = int'(frame_event.mode.pre_len) + int'(frame_event.mode.post_len) +
          (1 << frame_event.mode.degree) - 1 + int'(BODY_LEN);
      spacing = have_previous ? int'($signed(frame_event.t0 - previous_t0)) - frame_len : 0;
      move = frame_event.move == HFS_MOVE_EARLY ? -1 : frame_event.move == HFS_MOVE_LATE ? 1 : 0;
      t0 = frame_event.t0;
      frame = frame_event.frame;
      phase = frame_event.phase;
      $fwrite(file, "%0d %0d %0d %0d %0d %0d %0d %0d\n", cycle, t0, frame, phase,
              frame_event.locked, move, frame_event.discard, spacing);
      top_tb_pkg::events_seen++;
      if (frame_event.locked) top_tb_pkg::locked_events++;
      if (move != 0) top_tb_pkg::moves_seen++;

      // Both heads locked: the boundary moves by the reported step, at most one symbol
      if (have_previous && previous_locked && frame_event.locked && !frame_event.discard &&
          spacing != move) begin
        top_tb_pkg::spacing_errors++;
        $display("TOP-CHECK: frame %0d spacing %0d against move %0d", frame_event.frame, spacing,
                 move);
      end
      have_previous   <= 1'b1;
      previous_locked <= frame_event.locked;
      previous_t0     <= frame_event.t0;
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
  hfs_eq_ant_t                    ant_word;
  hfs_out_word_t                  word;
  hfs_eq_rsp_t                    response;
  logic signed   [     EXP_W-1:0] exponent_y;
  logic signed   [     EXP_W-1:0] exponent_h;
  logic          [   NOISE_W-1:0] noise_var;
  logic signed   [      IQ_W-1:0] part       [         4];
  logic          [    MEM_DW-1:0] body;
  logic          [    MEM_DW-1:0] channel;

  initial begin
    enabled = $test$plusargs("probe");
    if (enabled) begin
      job_file = $fopen("eq/eq_job.txt", "w");
      in_file  = $fopen("eq/eq_in.txt", "w");
      out_file = $fopen("eq/eq_out.txt", "w");
      rsp_file = $fopen("eq/eq_rsp.txt", "w");
      $fwrite(job_file, "# seq frame antennas constellation grid_step csi_scale");
      for (int a = 0; a < A; a++) $fwrite(job_file, " ey%0d eh%0d nv%0d", a, a, a);
      $fwrite(job_file, "\n");
      $fwrite(in_file, "# seq k");
      for (int a = 0; a < A; a++) $fwrite(in_file, " yr%0d yi%0d hr%0d hi%0d", a, a, a, a);
      $fwrite(in_file, "\n");
      $fwrite(out_file, "# seq k i q csi\n");
      $fwrite(rsp_file, "# seq frame exponent mer\n");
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
          $fwrite(job_file, "%0d %0d %0d %0d %0d %0d", seq, req.frame, A, cfg.constellation,
                  cfg.grid_step, cfg.csi_scale);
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
          body    = y_rdata[a];
          channel = h_rdata[a];
          part[0] = body[15:0];
          part[1] = body[31:16];
          part[2] = channel[15:0];
          part[3] = channel[31:16];
          $fwrite(in_file, " %0d %0d %0d %0d", part[0], part[1], part[2], part[3]);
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
  hfs_cplx_t                      sample;
  hfs_tnco_upd_t                  timing;
  hfs_cnco_upd_t                  carrier;
  logic signed    [         15:0] coef;
  logic signed    [         15:0] part_re;
  logic signed    [         15:0] part_im;
  logic signed    [         11:0] adc_re;
  logic signed    [         11:0] adc_im;
  logic signed    [         31:0] freq;
  logic signed    [TNCO_FRAC_W:0] step;

  initial begin
    enabled = $test$plusargs("probe");
    if (enabled) begin
      in_file   = $fopen("rsmp/rsmp_in.txt", "w");
      upd_file  = $fopen("rsmp/rsmp_upd.txt", "w");
      half_file = $fopen("rsmp/rsmp_half.txt", "w");
      sym_file  = $fopen("rsmp/rsmp_sym.txt", "w");
      $fwrite(in_file, "# i antenna re im brk\n");
      $fwrite(upd_file, "# kind apply_at value step late\n");
      $fwrite(half_file, "# h antenna re im on_time\n");
      $fwrite(sym_file, "# s antenna re im brk\n");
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
          sample  = half_iq[a];
          part_re = sample.re;
          part_im = sample.im;
          $fwrite(half_file, "%0d %0d %0d %0d %0d\n", halves, a, part_re, part_im, half_on_time);
        end
        halves = halves + 1;
      end
      if (sym_valid) begin
        for (int a = 0; a < A; a++) begin
          sample  = sym_iq[a];
          part_re = sample.re;
          part_im = sample.im;
          $fwrite(sym_file, "%0d %0d %0d %0d %0d\n", sym_meta.idx, a, part_re, part_im,
                  sym_meta.brk);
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
      vector_file = $fopen("fft/fft_vectors.txt", "w");
      job_file    = $fopen("fft/fft_jobs.txt", "w");
      $fwrite(vector_file, "# job kind headroom point in_re in_im out_re out_im exponent\n");
      $fwrite(job_file, "# job kind headroom exponent cycles stimulus param\n");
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
        job     = job + 1;
        running = 1'b0;
      end
    end
  end

  final
    if (enabled) begin
      $fclose(vector_file);
      $fclose(job_file);
    end

endmodule
