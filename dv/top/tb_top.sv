// Top-level testbench of hornfels-demod

`include "top_sync_probe.svh"
`include "top_large_probes.svh"

module tb_top;
  import hfs_pkg::*;
  import top_tb_pkg::*;

  localparam hfs_cfg_t CFG = HFS_CFG_BUILD;
  localparam int A = CFG.antennas;

  // One tick is 625 ns / 9120, so 240 core periods are exactly 19 ADC periods.
  localparam int CORE_HALF = 19;
  localparam int ADC_HALF = 240;
  localparam int FRAME_CYCLES = 213_333;
  localparam int CARRIERS = 3780;
  localparam int STIM_FRAC = 11;

  logic                          clk_core;
  logic                          rst_core_n = 1'b1;
  logic                          clk_adc;
  logic                          rst_adc_n = 1'b1;
  logic [      A-1:0][ADC_W-1:0] adc_i;
  logic [      A-1:0][ADC_W-1:0] adc_q;
  logic [      A-1:0][AGC_W-1:0] agc_gain;
  logic [ APB_AW-1:0]            paddr;
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic [       31:0]            pwdata;
  logic [        3:0]            pstrb;
  logic [        2:0]            pprot;
  logic [       31:0]            prdata;
  logic                          pready;
  logic                          pslverr;
  logic                          irq;
  logic                          m_axis_tvalid;
  logic                          m_axis_tready;
  logic [AXIS_DW-1:0]            m_axis_tdata;
  logic [AXIS_UW-1:0]            m_axis_tuser;
  logic                          m_axis_tlast;

  hfs_top #(
      .CFG(CFG)
  ) dut (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .clk_adc      (clk_adc),
      .rst_adc_n    (rst_adc_n),
      .adc_i        (adc_i),
      .adc_q        (adc_q),
      .agc_gain     (agc_gain),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast)
  );

  // Test settings
  string           test_name;
  string           gen_dir;
  int              seed;
  int              frames_wanted;
  int              max_frames;
  int              ready_pct;
  real             level_db;
  real             dc_offset;
  real             iq_gain_db;
  real             iq_phase_deg;
  int              iq_enable;
  int              dc_shift;
  int              agc_settle;
  int              trk_enable;
  int              scan_enable;
  int              dpll_shift;
  int              kp_shift;
  int              ki_shift;
  int              cir_margin;
  int              thr_factor;
  int              trk_apply;
  int              coarse_bypass;
  int              alias_first;
  int              agc_enable;
  int              search_eta;
  int              adapt_shift;
  int              window_backward;
  int              window_forward;
  int              switch_margin;
  int              switch_frames;
  int              floor_level;
  int              loss_count;
  int              loss_reacq;
  int              avg_shift;

  longint unsigned cycle;
  longint unsigned core_reset_cycle;

  // Clocks with an asynchronous phase between them
  int              adc_half = ADC_HALF;

  initial begin
    clk_core = 1'b0;
    forever #(CORE_HALF) clk_core = ~clk_core;
  end

  initial begin
    int phase;
    clk_adc = 1'b0;
    if (!$value$plusargs("seed=%d", phase)) phase = 1;
    #((phase * 7919) % (2 * ADC_HALF) + 3);
    forever #(adc_half) clk_adc = ~clk_adc;
  end

  always @(posedge clk_core) begin
    cycle <= cycle + 1;
    score::cycle = cycle;
  end

  // Tuner and ADC
  int     stim_file = 0;
  longint stim_samples;
  longint clipped;
  logic   stim_done;
  logic   adc_quiet;
  real    antenna_db          [A];
  real    nominal_power_sum   [A];
  longint nominal_power_count;
  longint railed              [A];
  longint agc_changes         [A];

  function automatic logic [ADC_W-1:0] adc_quantize(input real value);
    longint level;
    level = value >= 0.0 ? longint'($floor(value + 0.5)) : -longint'($floor(-value + 0.5));
    if (level > 2047 || level < -2048) clipped++;
    if (level > 2047) level = 2047;
    if (level < -2048) level = -2048;
    return ADC_W'(level);
  endfunction

  always @(negedge clk_adc) begin
    int  re        [A];
    int  im        [A];
    int  got;
    real gain;
    real vi;
    real vq;
    real imbalance;
    real skew;
    if (stim_file != 0 && !stim_done) begin
      got = 0;
      for (int a = 0; a < A; a++) got += $fscanf(stim_file, " %d %d", re[a], im[a]);
      if (got != 2 * A) begin
        stim_done = 1'b1;
        for (int a = 0; a < A; a++) begin
          re[a] = 0;
          im[a] = 0;
        end
      end else begin
        stim_samples++;
      end
      imbalance = $pow(10.0, iq_gain_db / 20.0);
      skew      = iq_phase_deg * 3.14159265358979 / 180.0;
      for (int a = 0; a < A; a++) begin
        gain = $pow(10.0, (level_db + antenna_db[a]) / 20.0) / real'(1 << STIM_FRAC);
        vi   = real'(re[a]) * gain;
        vq   = imbalance * (real'(im[a]) * gain * $cos(skew) + vi * $sin(skew));

        // Power at the nominal gain word, for the AGC target code
        nominal_power_sum[a] += vi * vi + vq * vq;

        gain = $pow(10.0, (real'(agc_gain[a]) - 2048.0) / 64.0 / 20.0);
        if (adc_quiet) gain = 0.0;
        adc_i[a] <= adc_quantize(vi * gain + dc_offset);
        adc_q[a] <= adc_quantize(vq * gain - dc_offset / 2);
      end
      nominal_power_count++;
    end else begin
      adc_i <= '0;
      adc_q <= '0;
    end
  end

  // Hold of the IQ loop of antenna 0 against the stimulus sample it keeps out of the update,
  // logged at every change (+iq_hold_log). The update in the cycle before edge e is that of the
  // sample taken at edge e - 7. The last record repeats the state at the end of the run.
  int     iq_hold_file = 0;
  longint iq_hold_taken         [8];
  longint iq_hold_edge = 0;
  logic   iq_hold_logged = 1'b0;

  always @(posedge clk_adc) begin
    logic held;
    if (iq_hold_file != 0) begin
      held = dut.g_fe[0].u_fe.iq_hold_adc;
      if (iq_hold_edge >= 7 && held != iq_hold_logged) begin
        $fwrite(iq_hold_file, "%0d %0d\n", iq_hold_taken[(iq_hold_edge-7)%8], held);
        iq_hold_logged = held;
      end
      iq_hold_taken[iq_hold_edge%8] = stim_samples - 1;
      iq_hold_edge++;
    end
  end

  final begin
    if (iq_hold_file != 0) begin
      $fwrite(iq_hold_file, "%0d %0d\n", iq_hold_taken[(iq_hold_edge-1)%8], iq_hold_logged);
      $fclose(iq_hold_file);
    end
  end

  // Samples with a component on a rail, as the front end takes them
  always @(posedge clk_adc or negedge rst_adc_n) begin
    if (!rst_adc_n) begin
      for (int a = 0; a < A; a++) railed[a] = 0;
    end else begin
      for (int a = 0; a < A; a++)
      if (adc_i[a] == 12'h7FF || adc_i[a] == 12'h800 || adc_q[a] == 12'h7FF || adc_q[a] == 12'h800)
        railed[a]++;
    end
  end

  // The gain word holds for a whole block between changes of the loop. A core reset turns
  // the loop off, and the word then jumps to its initial code at once, so the rule starts
  // again with the first change after the next commit.
  logic   [A-1:0][AGC_W-1:0] agc_previous;
  longint                    agc_age            [A];
  logic                      agc_loop_on = 1'b0;

  always @(posedge clk_adc or negedge rst_adc_n) begin
    if (!rst_adc_n) begin
      for (int a = 0; a < A; a++) begin
        agc_age[a]     = 1 << 20;
        agc_changes[a] = 0;
      end
      agc_previous = agc_gain;
    end else begin
      for (int a = 0; a < A; a++) begin
        agc_age[a]++;
        if (!agc_loop_on || !rst_core_n) agc_age[a] = 1 << 20;
        if (agc_gain[a] != agc_previous[a]) begin
          score::check(agc_age[a] >= 256, $sformatf(
                       "AGC word %0d of antenna %0d changed %0d ADC cycles after the last change",
                       agc_gain[a],
                       a,
                       agc_age[a]
                       ));
          agc_age[a] = 0;
          agc_changes[a]++;
        end
      end
      agc_previous = agc_gain;
    end
  end

  // ADC samples as the front end takes them, over the windows that a test opens
  int     adc_log_file = 0;
  int     adc_log_window = 0;
  longint adc_log_edge = 0;
  longint adc_log_left = 0;

  task automatic adc_log_open(input int window, input longint edges);
    if (adc_log_file == 0) begin
      adc_log_file = $fopen("top_adc.txt", "w");
      $fwrite(adc_log_file, "# window edge");
      for (int a = 0; a < A; a++) $fwrite(adc_log_file, " re%0d im%0d", a, a);
      $fwrite(adc_log_file, "\n");
    end
    adc_log_window = window;
    adc_log_edge   = 0;
    adc_log_left   = edges;
  endtask

  always @(posedge clk_adc) begin
    logic signed [ADC_W-1:0] re;
    logic signed [ADC_W-1:0] im;
    if (adc_log_left > 0) begin
      adc_log_edge++;
      adc_log_left--;
      $fwrite(adc_log_file, "%0d %0d", adc_log_window, adc_log_edge);
      for (int a = 0; a < A; a++) begin
        re = adc_i[a];
        im = adc_q[a];
        $fwrite(adc_log_file, " %0d %0d", re, im);
      end
      $fwrite(adc_log_file, "\n");
    end
  end

  // After an ADC reset the loop measures a whole block of 256 samples before its first step,
  // so the gain word must hold its reset code at least that long
  longint agc_hold_edge = 0;
  longint agc_hold_edges = 0;

  always @(posedge clk_adc) begin
    if (agc_hold_edge < agc_hold_edges) begin
      agc_hold_edge++;
      for (int a = 0; a < A; a++)
      score::check(agc_gain[a] == AGC_RESET_CODE, $sformatf(
                   "AGC word %0d of antenna %0d on ADC edge %0d after the reset",
                   agc_gain[a],
                   a,
                   agc_hold_edge
                   ));
    end
  end

  // APB master. Every thread posts its transfer to the one bus process below and waits for
  // it, so the bus sequence is compiled once rather than inlined at each of the many call
  // sites, which dominated the build time of the model.
  logic               apb_post_write;
  logic               apb_post_checked;
  logic        [15:0] apb_post_addr;
  logic        [31:0] apb_post_wdata;
  logic        [31:0] apb_done_rdata;
  logic               apb_done_error;
  int unsigned        apb_posted = 0;
  int unsigned        apb_served = 0;

  // Only one thread uses the bus at a time, because the main thread waits while polling runs.
  // A checked transfer must not answer PSLVERR.
  task automatic apb_transfer(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                              input logic checked);
    apb_post_write   = write;
    apb_post_addr    = addr;
    apb_post_wdata   = wdata;
    apb_post_checked = checked;
    apb_posted++;
    wait (apb_served == apb_posted);
  endtask

  task automatic apb_access(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error);
    apb_transfer(write, addr, wdata, 1'b0);
    rdata = apb_done_rdata;
    error = apb_done_error;
  endtask

  // The bus is driven with blocking writes on the falling edge
  initial begin
    int waits;
    forever begin
      wait (apb_posted != apb_served);
      @(posedge clk_core);
      @(negedge clk_core);
      paddr   = apb_post_addr;
      pwrite  = apb_post_write;
      pwdata  = apb_post_wdata;
      pstrb   = 4'hF;
      psel    = 1'b1;
      penable = 1'b0;
      @(negedge clk_core);
      penable = 1'b1;
      waits   = 0;
      do begin
        @(posedge clk_core);
        waits++;
      end while (!pready && waits < 64);
      score::check(pready, $sformatf("APB transfer at 0x%04h never completed", apb_post_addr));
      apb_done_rdata = prdata;
      apb_done_error = pslverr;
      cover_transfer(apb_post_write, apb_post_addr, apb_post_write ? apb_post_wdata : prdata,
                     pslverr);
      if (apb_post_checked && apb_post_write)
        score::check(!pslverr, $sformatf(
                     "write of 0x%08h to 0x%04h answered PSLVERR", apb_post_wdata, apb_post_addr));
      if (apb_post_checked && !apb_post_write)
        score::check(!pslverr, $sformatf("read of 0x%04h answered PSLVERR", apb_post_addr));
      if (apb_post_write && !pslverr && apb_post_addr == HFS_IRQ_STATUS_OFFSET && apb_post_wdata[15])
        report_lost_at_clear = report_lost_pulses;
      @(negedge clk_core);
      psel    = 1'b0;
      penable = 1'b0;
      apb_served++;
    end
  end

  // Read whose setup phase is the cycle that follows the current falling edge
  task automatic apb_read_now(input logic [15:0] addr, output logic [31:0] rdata,
                              output logic error);
    int waits;
    paddr   = addr;
    pwrite  = 1'b0;
    pstrb   = 4'h0;
    psel    = 1'b1;
    penable = 1'b0;
    @(posedge clk_core);
    penable <= 1'b1;
    waits = 0;
    do begin
      @(posedge clk_core);
      waits++;
    end while (!pready && waits < 64);
    score::check(pready, "first APB read after a reset never completed");
    rdata = prdata;
    error = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  // Configuration writes are kept for the readback after the commit
  logic [31:0] written[int];

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] value);
    apb_transfer(1'b1, addr, value, 1'b1);
    if (addr != HFS_COMMIT_OFFSET) written[int'(addr)] = value;
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] value);
    apb_transfer(1'b0, addr, '0, 1'b1);
    value = apb_done_rdata;
  endtask

  // Matched filter: SRRC, roll-off 0.05, two samples per symbol, 129 taps, unit DC gain in Q1.15
  function automatic real srrc(input real t);
    real beta;
    real pi;
    real den;
    beta = 0.05;
    pi   = 3.14159265358979;
    if (t < 1e-9 && t > -1e-9) return 1.0 - beta + 4.0 * beta / pi;
    if (16.0 * beta * beta * t * t > 1.0 - 1e-9 && 16.0 * beta * beta * t * t < 1.0 + 1e-9)
      return beta / $sqrt(
          2.0
      ) * ((1.0 + 2.0 / pi) * $sin(
          pi / (4.0 * beta)
      ) + (1.0 - 2.0 / pi) * $cos(
          pi / (4.0 * beta)
      ));
    den = pi * t * (1.0 - 16.0 * beta * beta * t * t);
    return ($sin(pi * t * (1.0 - beta)) + 4.0 * beta * t * $cos(pi * t * (1.0 + beta))) / den;
  endfunction

  task automatic program_filter();
    real coef[  FIR_HALF_TAPS];
    real sum;
    int  word[FIR_HALF_TAPS+1];
    sum = 0.0;
    for (int d = 0; d < FIR_HALF_TAPS; d++) begin
      coef[d] = srrc(real'(d) / 2.0);
      sum += d == 0 ? coef[d] : 2.0 * coef[d];
    end
    for (int d = 0; d < FIR_HALF_TAPS; d++) word[d] = int'($floor(coef[d] / sum * 32768.0 + 0.5));
    word[FIR_HALF_TAPS] = 0;
    reg_write(HFS_RSMP_TNCO_OFFSET, 32'd2158845995);
    reg_write(HFS_RSMP_FIR_OFFSET, FIR_MAX_TAPS);
    for (int pair = 0; pair < (FIR_HALF_TAPS + 1) / 2; pair++)
      reg_write(HFS_RSMP_FIR_COEF_OFFSET + 16'(4 * pair), {word[2*pair+1][15:0], word[2*pair][15:0]
                });
  endtask

  // Generator settings of the run
  int degree;
  int pn_taps;
  int pn_base;
  int pre_len;
  int post_len;
  int phase_count;
  int phase_state [256];

  task automatic read_generator();
    int    file;
    int    got;
    int    index;
    int    shift;
    string line;
    file = $fopen({gen_dir, "/config.txt"}, "r");
    score::check(file != 0, {"no generator configuration in ", gen_dir});
    if (file == 0) return;
    got = $fgets(line, file);
    got = $fscanf(
        file,
        " %d %d %d %d %d %d %d",
        degree,
        pn_taps,
        pn_base,
        pre_len,
        post_len,
        phase_count,
        index
    );
    $fclose(file);
    file = $fopen({gen_dir, "/phases.txt"}, "r");
    got  = $fgets(line, file);
    for (int k = 0; k < phase_count; k++)
      got = $fscanf(file, " %d %d %d", index, phase_state[k], shift);
    $fclose(file);
  endtask

  task automatic program_config();
    logic [31:0] status;
    int          polls;
    reg_write(HFS_FE_CTRL_OFFSET,
              32'(dc_shift) | 32'(agc_enable << 8) | 32'(iq_enable << 9) | 32'(1 << 16) | 32'(agc_settle << 20) | 32'(6 << 24));
    reg_write(HFS_FE_AGC_OFFSET, 32'(4096) | 32'(2048 << 16));
    program_filter();
    reg_write(HFS_ACQ_MODE_OFFSET, 32'(degree) | 32'(pre_len << 8) | 32'(post_len << 20));
    reg_write(HFS_ACQ_PN_OFFSET, 32'(pn_taps) | 32'(pn_base << 16));
    reg_write(HFS_ACQ_PHASE_OFFSET, 32'(phase_count) | 32'(cir_margin << 16));
    for (int k = 0; k < phase_count; k++)
      reg_write(HFS_PHASE_STAGE_OFFSET + 16'(4 * k), phase_state[k]);
    reg_write(HFS_ACQ_SETTLE_OFFSET, 2000);
    reg_write(HFS_ACQ_COARSE_OFFSET,
              32'(coarse_bypass) | 32'(10 << 8) | 32'(50 << 16) | 32'(1 << 24));
    reg_write(HFS_ACQ_WRAP_DIST_OFFSET, 2048);
    reg_write(HFS_ACQ_SEARCH_OFFSET,
              32'(search_eta) | 32'(adapt_shift << 8) | 32'(4 << 16) | 32'(1 << 24));
    reg_write(HFS_ACQ_WINDOW_OFFSET, 32'(window_backward) | 32'(window_forward << 16));
    reg_write(HFS_ACQ_SWITCH_OFFSET, 32'(switch_margin) | 32'(switch_frames << 8));
    reg_write(HFS_ACQ_THRESHOLD_OFFSET, 32'(32) | 32'(floor_level << 8) | 32'(2 << 16));
    reg_write(HFS_ACQ_LOSS_OFFSET, 32'(loss_count) | 32'(loss_reacq << 8) | 32'(scan_enable << 16));
    reg_write(HFS_TRK_CTRL_OFFSET,
              32'(trk_enable) | 32'(dpll_shift << 8) | 32'(kp_shift << 16) | 32'(ki_shift << 24));
    reg_write(HFS_TRK_APPLY_OFFSET, trk_apply);
    if (alias_first > 0) reg_write(HFS_ACQ_ALIAS_OFFSET, alias_first);
    reg_write(HFS_CHEST_CTRL_OFFSET,
              32'(avg_shift) | 32'(thr_factor << 8) | 32'(CFG.cir_taps << 16));
    reg_write(HFS_EQ_CTRL_OFFSET, 32'(2) | 32'(32 << 8));
    reg_write(HFS_EQ_POWER_OFFSET, 42);
    reg_write(HFS_EQ_GRID_OFFSET, 1214);
    reg_write(HFS_OUT_CTRL_OFFSET, 1);
    reg_write(HFS_IRQ_ENABLE_OFFSET, 32'h3FFF);
    reg_write(HFS_COMMIT_OFFSET, 1);
    polls = 0;
    do begin
      reg_read(HFS_COMMIT_STATUS_OFFSET, status);
      polls++;
    end while (status[0] && polls < 2000);
    score::check(!status[0], "commit still busy after 2000 polls");
    score::check(!status[8], $sformatf("commit rejected, status 0x%08h", status));
    score::check(status[2], $sformatf(
                 "derived tables not valid after the commit, status 0x%08h", status));
    agc_loop_on = 1'b1;

    // Shadow set and refilled staging bank read back what was written
    foreach (written[where]) begin
      reg_read(16'(where), status);
      score::check(status == written[where], $sformatf(
                   "register 0x%04h reads 0x%08h, written 0x%08h", where, status, written[where]));
    end
  endtask

  // Stream sink with random backpressure and stalls
  int                                  frames_file;
  int                                  carriers_file;
  int                                  ready_draw;
  longint                              stall_cycles;
  logic                                stall_armed;
  longint unsigned                     stall_first_valid;
  logic                                in_frame;
  int                                  carrier;
  hfs_axis_user_t                      frame_user;
  hfs_axis_data_t                      beat;
  hfs_axis_user_t                      user;
  int                                  frames_delivered;
  logic                                stream_broken;
  int                                  frames_cut;
  int                                  frame_gaps;
  logic                                have_frame;
  logic            [  FRAME_IDX_W-1:0] last_frame;
  longint unsigned                     frame_first_cycle;
  longint unsigned                     first_frame_cycle;
  logic                                held_valid;
  logic signed     [         IQ_W-1:0] beat_i;
  logic signed     [         IQ_W-1:0] beat_q;
  logic            [        CSI_W-1:0] beat_csi;
  logic signed     [        EXP_W-1:0] beat_exponent;
  logic            [AXIS_DW+AXIS_UW:0] held_beat;
  longint                              csi_sum;
  real                                 frame_csi                 [int];
  int                                  segment_carriers_file = 0;
  int                                  frame_segment_file;

  always @(posedge clk_core) begin
    ready_draw = $urandom_range(99);
    if (stall_armed && m_axis_tvalid && stall_first_valid == 0) stall_first_valid = cycle;
    if (stall_armed && stall_first_valid != 0 && cycle - stall_first_valid >= stall_cycles - 1)
      stall_armed = 1'b0;
    m_axis_tready <= !stall_armed && ready_draw < ready_pct;
  end

  always @(posedge clk_core) begin
    beat          = m_axis_tdata;
    user          = m_axis_tuser;
    beat_i        = beat.i;
    beat_q        = beat.q;
    beat_csi      = beat.csi;
    beat_exponent = beat.exponent;
    if (!rst_core_n) begin
      if (m_axis_tvalid) score::check(1'b0, "TVALID high in core reset");
      if (in_frame) begin
        frames_cut++;
        $display("TOP: frame %0d cut by the core reset after %0d carriers", frame_user.frame,
                 carrier);
      end
      in_frame   = 1'b0;
      held_valid = 1'b0;
      have_frame = 1'b0;
    end else begin
      if (!m_axis_tvalid)
        score::check(m_axis_tdata == '0 && m_axis_tuser == '0 && !m_axis_tlast,
                     "TDATA, TUSER or TLAST not 0 while TVALID is low");

      // A beat offered and not taken stays unchanged
      if (held_valid)
        score::check(m_axis_tvalid && {m_axis_tlast, m_axis_tuser, m_axis_tdata} == held_beat,
                     "stream beat changed or withdrawn before it was taken");
      held_valid = m_axis_tvalid && !m_axis_tready;
      held_beat  = {m_axis_tlast, m_axis_tuser, m_axis_tdata};

      if (m_axis_tvalid && m_axis_tready) begin
        if (!in_frame) begin
          score::check(user.start, "first beat of a frame without start");
          in_frame           = 1'b1;
          carrier            = 0;
          frame_user         = user;
          frame_first_cycle  = cycle;
          frame_segment_file = segment_carriers_file;
          csi_sum            = 0;
          if (first_frame_cycle == 0) first_frame_cycle = cycle;
        end else begin
          carrier++;
          score::check(!user.start, $sformatf(
                       "start inside frame %0d at carrier %0d", frame_user.frame, carrier));
          score::check(user.frame == frame_user.frame && user.phase == frame_user.phase,
                       "frame index or phase changed inside a frame");
        end
        score::check(m_axis_tlast == (carrier == CARRIERS - 1), $sformatf(
                     "TLAST %0d at carrier %0d", m_axis_tlast, carrier));
        csi_sum += longint'(beat_csi);
        $fwrite(carriers_file, "%0d %0d %0d %0d %0d %0d\n", frame_user.frame, carrier, beat_i,
                beat_q, beat_csi, beat_exponent);
        if (frame_segment_file != 0)
          $fwrite(
              frame_segment_file,
              "%0d %0d %0d %0d %0d %0d\n",
              frame_user.frame,
              carrier,
              beat_i,
              beat_q,
              beat_csi,
              beat_exponent
          );
        if (m_axis_tlast || carrier == CARRIERS - 1) begin
          // Indices wrap at 2^16, so a step of half the range or more means a frame went back
          if (have_frame)
            score::check(
                16'(frame_user.frame - last_frame) != 16'd0 &&
                           16'(frame_user.frame - last_frame) < 16'h8000,
                $sformatf("frame %0d delivered after frame %0d", frame_user.frame, last_frame));
          if (have_frame) frame_gaps += 32'(16'(frame_user.frame - last_frame - 16'd1));
          $fwrite(frames_file, "%0d %0d %0d %0d %0d %0d\n", frame_user.frame, frame_user.phase,
                  beat_exponent, frame_first_cycle, cycle,
                  have_frame ? 32'(16'(frame_user.frame - last_frame - 16'd1)) : 0);
          frame_csi[int'(frame_user.frame)] = real'(csi_sum) / CARRIERS;
          have_frame                        = 1'b1;
          last_frame                        = frame_user.frame;
          frames_delivered++;
          in_frame = 1'b0;
        end
      end
    end
  end

  // Register polling, the move log and the CFO of every locked head
  int          polls_file;
  int          moves_file;
  int          cfo_file;
  int          moves_logged;
  int          moves_lost;
  logic        move_log_hold;
  int          locked_seen;
  logic [31:0] acq_state;
  logic        was_locked;
  int          lock_count;
  int          lock_exits;

  task automatic poll_status();
    logic [31:0] value;
    logic [31:0] cfo;
    logic [31:0] drops;
    logic [31:0] level;
    reg_read(HFS_ACQ_STATE_OFFSET, acq_state);
    reg_read(HFS_TRK_CFO_OFFSET, cfo);
    reg_read(HFS_DROP_COUNT_OFFSET, drops);
    reg_read(HFS_MOVE_LEVEL_OFFSET, level);
    $fwrite(polls_file, "%0d %0d %0d %0d %0d\n", cycle, acq_state[2:0], $signed(cfo), drops,
            level[3:0]);
    if (acq_state[2:0] != ACQ_LOCKED && was_locked) begin
      lock_exits++;
      $display("TOP: lock left at cycle %0d (frame %.2f), state %0d", cycle,
               real'(cycle - core_reset_cycle) / FRAME_CYCLES, acq_state[2:0]);
    end
    if (acq_state[2:0] == ACQ_LOCKED && !was_locked) begin
      lock_count++;
      modes.sample(pre_len + post_len + (1 << degree) - 1, phase_count, A);
      $display("TOP: locked at cycle %0d (frame %.2f)", cycle,
               real'(cycle - core_reset_cycle) / FRAME_CYCLES);
    end
    was_locked = acq_state[2:0] == ACQ_LOCKED;
    for (int n = 0; n < (move_log_hold ? 0 : int'(level[3:0])); n++) begin
      reg_read(HFS_MOVE_LOG_OFFSET, value);
      score::check(value[31], "move log entry without VALID while MOVE_LEVEL counted it");
      score::check(value[17:16] == 2'd1 || value[17:16] == 2'd2, $sformatf(
                   "move log direction %0d", value[17:16]));
      $fwrite(moves_file, "%0d %0d %0d\n", cycle, value[15:0], value[17:16]);
      moves_logged++;
    end
  endtask

  task automatic serve_cycles(input longint unsigned cycles);
    longint unsigned        stop_cycle;
    logic            [31:0] cfo;
    logic            [31:0] sco;
    stop_cycle = cycle + cycles;
    while (cycle < stop_cycle) begin
      if (locked_events != locked_seen) begin
        locked_seen = locked_events;
        reg_read(HFS_TRK_CFO_OFFSET, cfo);
        reg_read(HFS_TRK_SCO_OFFSET, sco);
        $fwrite(cfo_file, "%0d %0d %0d %0d\n", locked_seen, cycle, $signed(cfo), $signed(sco));
      end
      if (cycle % 4096 < 64) poll_status();
      repeat (64) @(posedge clk_core);
      if (cycle - core_reset_cycle > longint'(max_frames) * FRAME_CYCLES) begin
        $display("TOP: watchdog after %0d frames", max_frames);
        return;
      end
    end
  endtask

  // Polling runs in a process of its own for the same reason as the bus
  longint unsigned serve_length;
  int unsigned     serve_posted = 0;
  int unsigned     serve_served = 0;

  task automatic serve(input longint unsigned cycles);
    serve_length = cycles;
    serve_posted++;
    wait (serve_served == serve_posted);
  endtask

  initial begin
    forever begin
      wait (serve_posted != serve_served);
      serve_cycles(serve_length);
      serve_served++;
    end
  end

  task automatic wait_frames(input int count);
    int target;
    target = frames_delivered + count;
    while (frames_delivered < target &&
           cycle - core_reset_cycle <= longint'(max_frames) * FRAME_CYCLES)
      serve(4096);
  endtask

  // Reset and bring-up: the ADC side leaves reset after the first commit
  // Both resets fall at tick 1, before any clock edge, so the asynchronous clear sees an edge
  task automatic bring_up();
    logic [31:0] value;
    #1;
    rst_core_n = 1'b0;
    rst_adc_n  = 1'b0;
    repeat (20) @(posedge clk_core);
    @(negedge clk_core);
    rst_core_n       = 1'b1;
    core_reset_cycle = cycle;
    repeat (4) @(posedge clk_core);
    reg_read(HFS_ID_OFFSET, value);
    score::check(value == ID_VALUE, $sformatf("ID reads 0x%08h", value));
    cover_load_map();

    // The largest margin the registers take, where a test asks for it
    if ($test$plusargs(
            "margin_largest"
        ) && cir_margin > field_largest(
            HFS_ACQ_PHASE_OFFSET, 16, 255
        ))
      cir_margin = field_largest(HFS_ACQ_PHASE_OFFSET, 16, 255);
    if (test_name == "reset_values") begin
      large_load_resets();
      large_check_resets("after power-on reset", 1'b0);
    end
    program_config();
    @(negedge clk_adc);
    rst_adc_n = 1'b1;
  endtask

  // Final reads and verdict
  task automatic finish_test(input string figure);
    logic [31:0] value;
    poll_status();
    reg_read(HFS_DROP_COUNT_OFFSET, value);
    $fwrite(polls_file, "# drops %0d\n", value);
    // A stream break or a loss of lock discards frames without counting them as drops
    if (stream_broken || lock_count > 1)
      score::check(frame_gaps >= int'(value), $sformatf(
                   "frame index gaps %0d below %0d counted drops", frame_gaps, value));
    else
      score::check(frame_gaps == int'(value), $sformatf(
                   "frame index gaps %0d against %0d counted drops", frame_gaps, value));
    score::check(drift_replaced == drift_lost_pulses, $sformatf(
                 "%0d drift reports replaced while waiting, %0d drift_lost pulses",
                 drift_replaced,
                 drift_lost_pulses
                 ));
    score::check(spacing_errors == 0, $sformatf(
                 "%0d locked heads spaced unlike their move", spacing_errors));
    score::check(spacing_largest <= 1, $sformatf(
                 "boundary stepped %0d symbols between two locked heads", spacing_largest));
    score::check(moves_logged + moves_lost == int'(moves_seen), $sformatf(
                 "%0d boundary moves logged and %0d lost, %0d frame events moved",
                 moves_logged,
                 moves_lost,
                 moves_seen
                 ));
    reg_read(HFS_REPORT_LOST_COUNT_OFFSET, value);
    score::check(
        int'(value) == (report_lost_pulses > 65535 ? 65535 : int'(report_lost_pulses)), $sformatf(
        "REPORT_LOST_COUNT %0d, %0d reports dropped by the tracking unit", value, report_lost_pulses
        ));
    reg_read(HFS_IRQ_STATUS_OFFSET, value);
    score::check(value[15] == (report_lost_pulses > report_lost_at_clear), $sformatf(
                 "IRQ_STATUS.REPORT_LOST %0d, %0d reports dropped since its last clear",
                 value[15],
                 report_lost_pulses - report_lost_at_clear
                 ));
    $display("TOP: %s %0d peak reports dropped by the tracking unit, %0d since the last clear",
             test_name, report_lost_pulses, report_lost_pulses - report_lost_at_clear);
    score::check(!value[13] || moves_lost > 0, "boundary-move log lost an entry");
    score::check(irq == |value[13:0], $sformatf(
                 "irq %0d with IRQ_STATUS 0x%04h, every flag enabled", irq, value[13:0]));
    $display("TOP: %s frames delivered %0d, cut %0d, gaps %0d, moves %0d, locks %0d, clipped %0d",
             test_name, frames_delivered, frames_cut, frame_gaps, moves_logged, lock_count,
             clipped);
    $display(
        "TOP: %s boundary over %0d pairs of locked heads: largest step %0d symbol (limit 1), %0d unlike their move, %0d of %0d moves logged",
        test_name, spacing_pairs, spacing_largest, spacing_errors, moves_logged, moves_seen);
    $display("TOP: %s simulated %0d core cycles (%.2f frames)", test_name,
             cycle - core_reset_cycle, real'(cycle - core_reset_cycle) / FRAME_CYCLES);
    if (figure != "") $display("%s", figure);
    $fclose(frames_file);
    $fclose(carriers_file);
    $fclose(polls_file);
    $fclose(moves_file);
    $fclose(cfo_file);
    if (adc_log_file != 0) $fclose(adc_log_file);
    if (resets_file != 0) $fclose(resets_file);
    if (score::failures == 0 && score::checks > 0)
      $display("RESULT: PASS %s (%0d checks)", test_name, score::checks);
    else
      $display(
          "RESULT: FAIL %s: %0d of %0d checks failed", test_name, score::failures, score::checks
      );
    $finish;
  endtask

  // Reset of one domain alone in mid-frame output
  longint unsigned reset_cycle;
  int              frames_at_reset;
  int              resets_file = 0;

  // Cycles and stimulus samples of a reset, for the frame checks after the run
  task automatic reset_record(input bit core, input longint unsigned assert_cycle,
                              input longint assert_sample);
    if (resets_file == 0) begin
      resets_file = $fopen("top_resets.txt", "w");
      $fwrite(resets_file, "# core assert_cycle release_cycle assert_sample release_sample\n");
    end
    $fwrite(resets_file, "%0d %0d %0d %0d %0d\n", core, assert_cycle, cycle, assert_sample,
            stim_samples);
    $fflush(resets_file);
  endtask

  // A read whose setup phase is the first cycle after the core leaves reset, which is the
  // second rising edge after rst_core_n rises. It must take exactly one wait state and answer
  // FRAME_COUNT's reset value. Everything is sampled at the falling edge, away from the bus
  // edge. Called at the falling edge where rst_core_n rose.
  task automatic first_read_after_core_reset();
    @(negedge clk_core);
    score::check(!pready && !m_axis_tvalid, "PREADY or TVALID high on the first edge after reset");
    @(negedge clk_core);
    score::check(!pready && !m_axis_tvalid, "PREADY or TVALID high on the second edge after reset");
    paddr   = HFS_FRAME_COUNT_OFFSET;
    pwrite  = 1'b0;
    pstrb   = 4'h0;
    psel    = 1'b1;
    penable = 1'b0;
    @(negedge clk_core);
    penable = 1'b1;
    #(CORE_HALF / 2);
    score::check(!pready, "PREADY high in the first cycle of the first access after reset");
    @(negedge clk_core);
    score::check(pready, "first access after reset not complete after one wait state");
    score::check(prdata == 0 && !pslverr, $sformatf(
                 "first read after core reset gave FRAME_COUNT %0d, PSLVERR %0d", prdata, pslverr));
    score::check(!m_axis_tvalid, "TVALID high in the first cycles after reset");
    @(negedge clk_core);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic reset_mid_traffic(input bit core);
    logic   [31:0] value;
    logic          error;
    int            flushes;
    longint        assert_sample;
    while (!in_frame) @(posedge clk_core);
    repeat (1000) @(posedge clk_core);
    frames_at_reset = frames_delivered;
    if (core) begin
      $display("TOP: core reset at cycle %0d, carrier %0d of frame %0d", cycle, carrier,
               frame_user.frame);
      @(negedge clk_core);
      rst_core_n    = 1'b0;
      agc_loop_on   = 1'b0;
      reset_cycle   = cycle;
      assert_sample = stim_samples;

      // A transfer in reset never completes
      @(posedge clk_core);
      paddr   <= HFS_ID_OFFSET;
      pwrite  <= 1'b0;
      psel    <= 1'b1;
      penable <= 1'b0;
      @(posedge clk_core);
      penable <= 1'b1;
      repeat (30) begin
        @(posedge clk_core);
        score::check(!pready, "PREADY high in core reset");
        score::check(!m_axis_tvalid, "TVALID high in core reset");
      end
      psel    <= 1'b0;
      penable <= 1'b0;
      @(negedge clk_core);

      // First access right after the reset ends
      rst_core_n       = 1'b1;
      core_reset_cycle = cycle;
      reset_record(1'b1, reset_cycle, assert_sample);
      first_read_after_core_reset();
      reg_read(HFS_ID_OFFSET, value);
      score::check(value == ID_VALUE, $sformatf("ID reads 0x%08h after core reset", value));
      reg_read(HFS_COMMIT_STATUS_OFFSET, value);
      score::check(value == 0, $sformatf("COMMIT_STATUS 0x%08h after core reset", value));
      was_locked = 1'b0;
      program_config();
    end else begin
      reg_read(HFS_FLUSH_COUNT_OFFSET, value);
      flushes = int'(value);
      $display("TOP: ADC reset at cycle %0d, carrier %0d of frame %0d", cycle, carrier,
               frame_user.frame);
      @(negedge clk_adc);
      rst_adc_n     = 1'b0;
      stream_broken = 1'b1;
      reset_cycle   = cycle;
      assert_sample = stim_samples;
      repeat (3) @(posedge clk_adc);
      for (int a = 0; a < A; a++)
      score::check(agc_gain[a] == AGC_RESET_CODE, $sformatf("AGC word %0d in ADC reset", agc_gain[a]
                   ));
      repeat (60) @(posedge clk_adc);
      @(negedge clk_adc);
      rst_adc_n = 1'b1;

      // The samples after the release, for the first word that reaches the core
      adc_log_open(1, 400);
      agc_hold_edge  = 0;
      agc_hold_edges = 250;
      reset_record(1'b0, reset_cycle, assert_sample);

      // APB read in the first core cycle after the release
      @(negedge clk_core);
      apb_read_now(HFS_ID_OFFSET, value, error);
      score::check(value == ID_VALUE && !error, $sformatf(
                   "first read after ADC reset gave 0x%08h, error %0d", value, error));
      serve(FRAME_CYCLES / 4);
      reg_read(HFS_FLUSH_COUNT_OFFSET, value);
      score::check(int'(value) == flushes + 1, $sformatf(
                   "flush count %0d after one ADC reset from %0d", value, flushes));
      reg_read(HFS_ACQ_STATE_OFFSET, value);
      score::check(value[2:0] != ACQ_LOCKED, "still locked a quarter frame after the ADC reset");
      score::check(frames_delivered <= frames_at_reset + 1,
                   "more than the frame in output followed the break");
    end
  endtask

  `include "tb_top_heads.svh"
  `include "tb_top_large.svh"
  `include "tb_top_channel.svh"
  `include "tb_top_errors.svh"
  `include "tb_top_cover.svh"

  // The longer scenarios run in processes of their own, each started by the main thread
  // after the bring-up. Verilator copies every task into the process that calls it, and one
  // process holding them all took most of the build time of the model.
  logic  scenario_started = 1'b0;
  logic  scenario_finished = 1'b0;
  string scenario_figure;

  initial begin
    wait (scenario_started);
    if (test_name == "rotating" || test_name == "mode_change" || test_name == "false_lock" ||
        test_name == "alias_twice" || test_name == "alias_limit" || test_name == "alias_drift") begin
      heads_scenario(scenario_figure);
      scenario_finished = 1'b1;
    end
  end

  initial begin
    wait (scenario_started);
    if (test_name == "reset_values") begin
      large_reset_values(scenario_figure);
      scenario_finished = 1'b1;
    end
  end

  initial begin
    wait (scenario_started);
    if (test_name == "registers") begin
      large_registers(scenario_figure);
      scenario_finished = 1'b1;
    end
  end

  initial begin
    wait (scenario_started);
    if (test_name == "frontend") begin
      large_frontend(scenario_figure);
      scenario_finished = 1'b1;
    end
  end

  initial begin
    wait (scenario_started);
    case (test_name)
      "moves": large_moves(scenario_figure);
      "snapshot": large_snapshot_test(scenario_figure);
      "channel_flag": large_channel_flag(scenario_figure);
      default: ;
    endcase
    if (test_name == "moves" || test_name == "snapshot" || test_name == "channel_flag")
      scenario_finished = 1'b1;
  end

  initial begin
    wait (scenario_started);
    if (test_name == "commit_states" || test_name == "relock" || test_name == "stall_commit" ||
        test_name == "break_states") begin
      errors_scenario(scenario_figure);
      scenario_finished = 1'b1;
    end
  end

  initial begin
    wait (scenario_started);
    case (test_name)
      "multipath", "fading", "echo_guard", "prepath_fade", "switch", "fade_all", "echo_beyond",
          "echo_sweep", "mer_long", "prepath_strong", "span_clean", "span_beyond", "floor_clean":
      begin
        channel_test(scenario_figure);
        scenario_finished = 1'b1;
      end
      default: ;
    endcase
  end

  initial begin
    string        figure;
    logic  [31:0] value;
    real          stall_frames;
    int           drops_before;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("gen=%s", gen_dir)) gen_dir = "gen";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", frames_wanted)) frames_wanted = 3;
    if (!$value$plusargs("max_frames=%d", max_frames)) max_frames = 16;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("level_db=%f", level_db)) level_db = -6.0;
    if (!$value$plusargs("dc=%f", dc_offset)) dc_offset = 12.0;
    if (!$value$plusargs("iq_gain_db=%f", iq_gain_db)) iq_gain_db = 0.0;
    if (!$value$plusargs("iq_phase_deg=%f", iq_phase_deg)) iq_phase_deg = 0.0;
    if (!$value$plusargs("iq_enable=%d", iq_enable)) iq_enable = 0;
    if (!$value$plusargs("dc_shift=%d", dc_shift)) dc_shift = 15;
    if (!$value$plusargs("agc_settle=%d", agc_settle)) agc_settle = 4;
    if (!$value$plusargs("trk_enable=%d", trk_enable)) trk_enable = 3;
    if (!$value$plusargs("scan_enable=%d", scan_enable)) scan_enable = 0;
    if (!$value$plusargs("dpll_shift=%d", dpll_shift)) dpll_shift = 1;
    if (!$value$plusargs("kp_shift=%d", kp_shift)) kp_shift = 1;
    if (!$value$plusargs("ki_shift=%d", ki_shift)) ki_shift = 12;
    if (!$value$plusargs("margin=%d", cir_margin)) cir_margin = 20;
    if (!$value$plusargs("thr_factor=%d", thr_factor)) thr_factor = 128;
    if (!$value$plusargs("trk_apply=%d", trk_apply)) trk_apply = 32;
    if (!$value$plusargs("alias_first=%d", alias_first)) alias_first = 0;
    if (!$value$plusargs("agc=%d", agc_enable)) agc_enable = 1;
    if (!$value$plusargs("eta=%d", search_eta)) search_eta = 64;
    if (!$value$plusargs("adapt_shift=%d", adapt_shift)) adapt_shift = 3;
    if (!$value$plusargs("window_bsw=%d", window_backward)) window_backward = 20;
    if (!$value$plusargs("window_fsw=%d", window_forward)) window_forward = 60;
    if (!$value$plusargs("switch_margin=%d", switch_margin)) switch_margin = 64;
    if (!$value$plusargs("switch_frames=%d", switch_frames)) switch_frames = 3;
    if (!$value$plusargs("floor=%d", floor_level)) floor_level = 16;
    if (!$value$plusargs("loss_count=%d", loss_count)) loss_count = 4;
    if (!$value$plusargs("loss_reacq=%d", loss_reacq)) loss_reacq = 2;
    if (!$value$plusargs("avg_shift=%d", avg_shift)) avg_shift = 0;
    coarse_bypass = $test$plusargs("coarse_bypass");
    for (int a = 0; a < A; a++) begin
      if (!$value$plusargs($sformatf("antenna%0d_db=%%f", a), antenna_db[a])) antenna_db[a] = 0.0;
      nominal_power_sum[a] = 0.0;
    end
    nominal_power_count = 0;
    adc_quiet           = 1'b0;
    void'($urandom(seed));

    cycle             = 0;
    stim_samples      = 0;
    clipped           = 0;
    frames_delivered  = 0;
    frames_cut        = 0;
    frame_gaps        = 0;
    carrier           = 0;
    in_frame          = 1'b0;
    held_valid        = 1'b0;
    have_frame        = 1'b0;
    moves_logged      = 0;
    moves_lost        = 0;
    move_log_hold     = 1'b0;
    locked_seen       = 0;
    lock_count        = 0;
    lock_exits        = 0;
    was_locked        = 1'b0;
    core_reset_cycle  = 0;
    stim_done         = 1'b0;
    stream_broken     = 1'b0;
    stall_armed       = 1'b0;
    stall_first_valid = 0;
    first_frame_cycle = 0;
    psel              = 1'b0;
    penable           = 1'b0;
    pwrite            = 1'b0;
    paddr             = '0;
    pwdata            = '0;
    pstrb             = '0;
    pprot             = '0;
    m_axis_tready     = 1'b0;
    adc_i             = '0;
    adc_q             = '0;
    frames_file       = $fopen("top_frames.txt", "w");
    carriers_file     = $fopen("top_carriers.txt", "w");
    polls_file        = $fopen("top_polls.txt", "w");
    moves_file        = $fopen("top_moves.txt", "w");
    cfo_file          = $fopen("top_cfo.txt", "w");
    if ($test$plusargs("iq_hold_log")) begin
      iq_hold_file = $fopen("top_iq_hold.txt", "w");
      $fwrite(iq_hold_file, "# sample held\n");
    end
    $fwrite(frames_file, "# frame phase exponent first_cycle last_cycle gap\n");
    $fwrite(carriers_file, "# frame k i q csi exponent\n");
    $fwrite(polls_file, "# cycle state cfo drops move_level\n");
    $fwrite(moves_file, "# cycle frame direction\n");
    $fwrite(cfo_file, "# locked cycle cfo sco\n");

    read_generator();
    stim_file = $fopen({gen_dir, "/adc.txt"}, "r");
    score::check(stim_file != 0, {"no ADC stimulus in ", gen_dir});
    if (stim_file != 0) void'($fgets(figure, stim_file));
    figure = "";
    bring_up();

    case (test_name)
      "smoke", "bittrue", "mer", "cfo": begin
        wait_frames(frames_wanted);
        score::check(lock_count > 0, "lock never reached");
        score::check(frames_delivered >= frames_wanted, $sformatf(
                     "%0d of %0d frames delivered", frames_delivered, frames_wanted));
        if (test_name == "bittrue")
          figure = $sformatf(
              "top_bittrue: %0d frames delivered with the probes on", frames_delivered
          );
        if (test_name == "smoke")
          figure = $sformatf(
              "top_smoke: %0d whole frames of %0d carriers after lock", frames_delivered, CARRIERS
          );
      end
      "acq": begin
        while (frames_delivered == 0 && cycle - core_reset_cycle <= 12 * FRAME_CYCLES) serve(4096);
        figure = first_frame_cycle == 0 ? "top_acq: no valid frame within 12 frames" : $sformatf(
            "top_acq: seed %0d first valid frame after %.3f frames",
            seed,
            real'(first_frame_cycle - core_reset_cycle) / FRAME_CYCLES
        );
        $display("TOP-ACQ %0d %0d", seed,
                 first_frame_cycle == 0 ? -1 : longint'(first_frame_cycle - core_reset_cycle));
        wait_frames(1);
      end
      "stall": begin
        // The small build holds about 1.66 frames, so a third stall goes past that
        for (int round = 0; round < 3; round++) begin
          stall_frames = round == 0 ? 0.9 : round == 1 ? 1.6 : 2.2;
          wait_frames(2);
          reg_read(HFS_DROP_COUNT_OFFSET, value);
          drops_before = int'(value);
          while (in_frame) @(posedge clk_core);
          stall_cycles      = longint'(stall_frames * FRAME_CYCLES);
          stall_first_valid = 0;
          stall_armed       = 1'b1;
          while (stall_armed) serve(4096);
          wait_frames(3);
          reg_read(HFS_DROP_COUNT_OFFSET, value);
          $display("top_stall: stall of %.1f frames dropped %0d frames", stall_frames,
                   int'(value) - drops_before);
          if (round == 0)
            score::check(int'(value) == drops_before, "a stall of 0.9 frame dropped frames");
          if (round == 2)
            score::check(int'(value) > drops_before, "a stall of 2.2 frames dropped nothing");
        end

        // A drop shows in the index only once the frame after it is delivered
        wait_frames(2);
        reg_read(HFS_DROP_COUNT_OFFSET, value);
        figure = $sformatf("top_stall: %0d frames missing from the index, %0d counted drops",
                           frame_gaps, value);
      end
      "reset_adc", "reset_core": begin
        wait_frames(2);
        reset_mid_traffic(test_name == "reset_core");
        wait_frames(4);
        score::check(
            frames_delivered >= frames_at_reset + 4, $sformatf(
            "%0d frames delivered after the reset, 4 wanted", frames_delivered - frames_at_reset));
        figure = $sformatf(
            "top_%s: four whole frames again %.2f frames after the reset",
            test_name,
            real'(cycle - reset_cycle) / FRAME_CYCLES
        );
      end
      "rotating", "mode_change", "false_lock", "alias_twice", "alias_limit", "alias_drift", "reset_values", "registers", "frontend", "moves",
          "snapshot", "channel_flag", "multipath", "fading", "echo_guard", "prepath_fade",
          "switch", "fade_all", "echo_beyond", "echo_sweep", "mer_long", "prepath_strong",
          "span_clean", "span_beyond", "floor_clean", "commit_states", "relock", "stall_commit",
          "break_states": begin
        scenario_started = 1'b1;
        wait (scenario_finished);
        figure = scenario_figure;
      end
      default: score::check(1'b0, {"unknown test ", test_name});
    endcase
    finish_test(figure);
  end

  // Cycle watchdog
  initial begin
    int limit;
    if (!$value$plusargs("max_frames=%d", limit)) limit = 16;
    #1;
    forever begin
      @(posedge clk_core);
      if (cycle > longint'(limit + 2) * FRAME_CYCLES + 1_000_000) begin
        $display("RESULT: FAIL watchdog after %0d core cycles", cycle);
        $finish;
      end
    end
  end

endmodule
