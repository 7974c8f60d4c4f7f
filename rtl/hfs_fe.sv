// Front end of one antenna in the ADC clock domain.
//
// Samples pass DC removal and IQ correction into the asynchronous FIFO that the
// core reads, while the AGC loop measures the DC-free power and drives the
// tuner's gain word. Configuration arrives from the core and status returns
// through handshake synchronizers, both offered every cycle.
module hfs_fe
  import hfs_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 16,
    parameter int unsigned STAGES     = 2
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  hfs_adc_t             adc,
    output logic     [AGC_W-1:0] agc_gain,

    input  logic           core_clk,
    input  logic           core_rst_n,
    input  hfs_fe_cfg_t    cfg,
    input  logic           iq_hold,
    output hfs_fe_status_t status,
    output logic           fifo_rvalid,
    input  logic           fifo_rready,
    output hfs_fifo_word_t fifo_rdata,
    output logic           fifo_overflow,
    output logic           fifo_flush
);

  localparam hfs_fe_cfg_t CFG_RESET = '{agc_init: AGC_RESET_CODE, default: '0};
  localparam int unsigned PIPE = 5;
  localparam int unsigned ARM = STAGES + 3;
  localparam int unsigned ARM_W = $clog2(ARM + 1);

  // Configuration into the ADC domain
  logic        cfg_arrived;
  hfs_fe_cfg_t cfg_word;
  hfs_fe_cfg_t cfg_adc;

  hfs_hs_sync #(
      .data_t(hfs_fe_cfg_t),
      .STAGES(STAGES)
  ) u_cfg_sync (
      .src_clk  (core_clk),
      .src_rst_n(core_rst_n),
      .src_valid(1'b1),
      .src_ready(),
      .src_data (cfg),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_valid(cfg_arrived),
      .dst_data (cfg_word)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_adc <= CFG_RESET;
    end else if (cfg_arrived) begin
      cfg_adc <= cfg_word;
    end
  end

  // Input register and clipping count
  hfs_adc_t            adc_q;
  logic     [PIPE-1:0] valid_pipe;
  logic                clipped;
  logic     [    15:0] sat_count;

  assign clipped = (adc_q.re == {1'b1, {(ADC_W - 1) {1'b0}}}) ||
      (adc_q.re == {1'b0, {(ADC_W - 1) {1'b1}}}) ||
      (adc_q.im == {1'b1, {(ADC_W - 1) {1'b0}}}) ||
      (adc_q.im == {1'b0, {(ADC_W - 1) {1'b1}}});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adc_q      <= '0;
      valid_pipe <= '0;
      sat_count  <= '0;
    end else begin
      adc_q      <= adc;
      valid_pipe <= {valid_pipe[PIPE-2:0], 1'b1};
      if (valid_pipe[0] && clipped) begin
        sat_count <= sat_count + 16'd1;
      end
    end
  end

  // IQ hold from the core's frame timing. It changes a few times per frame,
  // far slower than either clock, so a plain synchronizer is enough. It resets
  // to held, as the core does while it has no frame timing.
  logic iq_hold_adc;

  hfs_sync #(
      .WIDTH      (1),
      .STAGES     (STAGES),
      .RESET_VALUE(1'b1)
  ) u_hold_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (iq_hold),
      .q    (iq_hold_adc)
  );

  // DC removal, AGC and IQ correction
  hfs_adc_t        dc_free;
  hfs_adc_t        corrected;
  logic     [15:0] power;

  hfs_fe_dc u_dc (
      .clk     (clk),
      .rst_n   (rst_n),
      .in      (adc_q),
      .dc_shift(cfg_adc.dc_shift),
      .out     (dc_free)
  );

  hfs_fe_agc u_agc (
      .clk             (clk),
      .rst_n           (rst_n),
      .in              (dc_free),
      .in_valid        (valid_pipe[1]),
      .agc_enable      (cfg_adc.agc_enable),
      .agc_target      (cfg_adc.agc_target),
      .agc_attack_shift(cfg_adc.agc_attack_shift),
      .agc_settle_shift(cfg_adc.agc_settle_shift),
      .agc_init        (cfg_adc.agc_init),
      .gain            (agc_gain),
      .power           (power)
  );

  hfs_fe_iq u_iq (
      .clk          (clk),
      .rst_n        (rst_n),
      .in           (dc_free),
      .iq_enable    (cfg_adc.iq_enable),
      .hold         (iq_hold_adc),
      .iq_step_shift(cfg_adc.iq_step_shift),
      .out          (corrected)
  );

  // FIFO into the core
  logic     overflow;
  logic     fifo_brk;
  hfs_adc_t fifo_iq;

  hfs_async_fifo #(
      .data_t(hfs_adc_t),
      .DEPTH (FIFO_DEPTH),
      .STAGES(STAGES)
  ) u_fifo (
      .wclk    (clk),
      .wrst_n  (rst_n),
      .wvalid  (valid_pipe[PIPE-1]),
      .wdata   (corrected),
      .wfull   (),
      .wflush  (),
      .overflow(overflow),
      .rclk    (core_clk),
      .rrst_n  (core_rst_n),
      .rvalid  (fifo_rvalid),
      .rready  (fifo_rready),
      .rdata   (fifo_iq),
      .rbrk    (fifo_brk),
      .rflush  (fifo_flush)
  );

  assign fifo_rdata = '{brk: fifo_brk, iq: fifo_iq};

  // Status back to the core
  hfs_fe_status_t status_adc;

  assign status_adc = '{agc_gain: agc_gain, sat_count: sat_count, power: power};

  hfs_hs_sync #(
      .data_t(hfs_fe_status_t),
      .STAGES(STAGES)
  ) u_status_sync (
      .src_clk  (clk),
      .src_rst_n(rst_n),
      .src_valid(1'b1),
      .src_ready(),
      .src_data (status_adc),
      .dst_clk  (core_clk),
      .dst_rst_n(core_rst_n),
      .dst_valid(),
      .dst_data (status)
  );

  // Overflow pulses into the core domain. The toggle crosses through two more
  // flops than the ADC-side up flag, so the core sees an ADC reset before the
  // toggle's reset edge and does not count it as a drop.
  logic             overflow_toggle;
  logic             adc_up;
  logic             adc_up_core;
  logic             toggle_core;
  logic             toggle_seen;
  logic [ARM_W-1:0] arm_count;
  logic             armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_toggle <= 1'b0;
      adc_up          <= 1'b0;
    end else begin
      adc_up <= 1'b1;
      if (overflow) begin
        overflow_toggle <= !overflow_toggle;
      end
    end
  end

  hfs_sync #(
      .WIDTH (1),
      .STAGES(STAGES)
  ) u_up_sync (
      .clk  (core_clk),
      .rst_n(core_rst_n),
      .d    (adc_up),
      .q    (adc_up_core)
  );

  hfs_sync #(
      .WIDTH (1),
      .STAGES(STAGES + 2)
  ) u_toggle_sync (
      .clk  (core_clk),
      .rst_n(core_rst_n),
      .d    (overflow_toggle),
      .q    (toggle_core)
  );

  assign armed = (arm_count == ARM_W'(ARM));

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      arm_count     <= '0;
      toggle_seen   <= 1'b0;
      fifo_overflow <= 1'b0;
    end else begin
      if (!armed) begin
        arm_count <= arm_count + ARM_W'(1);
      end
      toggle_seen   <= toggle_core;
      fifo_overflow <= armed && adc_up_core && (toggle_core != toggle_seen);
    end
  end

`ifndef SYNTHESIS
  a_fifo_word_stable :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      fifo_rvalid && !fifo_rready |=> fifo_rvalid && $stable(
      fifo_rdata
  ))
  else $error("hfs_fe FIFO word changed before it was popped");

  a_gain_steady :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_adc.agc_enable && $past(
      cfg_adc.agc_enable
  ) && !u_agc.step_valid |=> $stable(
      agc_gain
  ))
  else $error("hfs_fe gain word changed outside a block update");
`endif

endmodule
