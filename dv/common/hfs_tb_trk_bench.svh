// hfs_trk alone on a steady symbol stream, with the stimulus and model checks of tb_trk and
// tb_trk_wait

localparam hfs_cfg_t CFG = HFS_CFG_SMALL;
localparam logic [TNCO_W-1:0] TNCO_NOMINAL = 32'd2158843244;
localparam int unsigned FRAME_SYMS = 4200;
localparam int unsigned FIRST_POS = 1000;
localparam int unsigned REPORT_DELAY = 300;
localparam int unsigned WINDOW_END = 600;
localparam int unsigned DRIFT_START = 150;
localparam int unsigned APPLY_OFFSET = 32;
localparam int unsigned SYMBOL_CYCLES = 4;
localparam real AMPLITUDE = 1048576.0;
localparam int FIRST_SYMBOL = 1;

logic clk = 1'b0;
logic rst_n = 1'b0;

always #1 clk = ~clk;

// Unit under test
hfs_trk_cfg_t trk_cfg;
hfs_tb_tally  tally = new();

`include "hfs_tb_trk.svh"

// Symbol stream
logic [SYM_IDX_W-1:0] latest;
int                   sym_phase;

always @(posedge clk) begin
  if (!rst_n) begin
    sym_valid <= 1'b0;
    sym_meta  <= '0;
    latest    <= '0;
    sym_phase <= 0;
  end else begin
    sym_valid <= 1'b0;
    sym_phase <= (sym_phase + 1) % SYMBOL_CYCLES;
    if (sym_phase == 0) begin
      sym_valid    <= 1'b1;
      sym_meta     <= '0;
      sym_meta.idx <= latest + 1'b1;
      latest       <= latest + 1'b1;
    end
  end
end

// Updates against the model
// Call this once a cycle out of reset, ahead of any lost-report check of the same cycle, so
// the model sees the updates before it drops a report.
function automatic void check_outputs();
  if (cnco_valid) check_update(0, cnco_upd.apply_at, long_value(cnco_upd.freq), 0, int'(latest));
  if (tnco_valid) begin
    check_update(1, tnco_upd.apply_at, longint'(tnco_upd.rate), long_value(
                 TNCO_W'(tnco_upd.phase_step)), int'(latest));
  end
  if (deadline_miss) $fatal(1, "deadline miss at symbol %0d, every update is in time", latest);
endfunction

// Stimulus values
function automatic hfs_acc_t phasor(real magnitude, real angle);
  hfs_acc_t value;
  value.re = CORR_ACC_W'($rtoi(magnitude * $cos(angle)));
  value.im = CORR_ACC_W'($rtoi(magnitude * $sin(angle)));
  return value;
endfunction

function automatic logic [PEAK_POWER_W-1:0] power(hfs_acc_t value);
  longint re = longint'(value.re) >>> 8;
  longint im = longint'(value.im) >>> 8;
  return PEAK_POWER_W'(re * re + im * im);
endfunction

function automatic logic [SYM_IDX_W-1:0] head_pos(int frame);
  return SYM_IDX_W'(FIRST_POS + frame * FRAME_SYMS);
endfunction

// A head measured tau symbols early, its carrier at angle
function automatic hfs_peak_t head_report(int frame, logic pair, real tau, real angle);
  hfs_peak_t p;
  p                = '0;
  p.pair           = pair;
  p.distance       = (FRAME_LEN_W + 1)'(FRAME_SYMS);
  p.pos            = head_pos(frame);
  p.pos_next       = p.pos;
  p.last_idx       = p.pos + SYM_IDX_W'(WINDOW_END);
  p.value[0]       = phasor(AMPLITUDE, angle);
  p.value_next[0]  = p.value[0];
  p.value_early[0] = phasor(AMPLITUDE * (0.5 - tau), angle);
  p.value_late[0]  = phasor(AMPLITUDE * (0.5 + tau), angle);
  p.on_time        = power(p.value[0]);
  p.early          = power(p.value_early[0]);
  p.late           = power(p.value_late[0]);
  return p;
endfunction

// The repeated part of a head against its first part, turned by angle over span symbols
function automatic hfs_peak_t alias_report(int frame, logic first, logic last, int span,
                                           real angle);
  hfs_peak_t p;
  p               = '0;
  p.alias_pair    = 1'b1;
  p.pair          = first;
  p.alias_last    = last;
  p.frame_len     = FRAME_LEN_W'(FRAME_SYMS);
  p.head_len      = (HEAD_LEN_W + 1)'(span);
  p.pos           = head_pos(frame);
  p.pos_next      = p.pos;
  p.last_idx      = p.pos + SYM_IDX_W'(WINDOW_END);
  p.value_next[0] = phasor(AMPLITUDE / 2.0, 0.3);
  p.value[0]      = phasor(AMPLITUDE / 2.0, 0.3 + angle);
  return p;
endfunction

// Measurements to the model in the order the unit takes them
int seq;

task automatic offer(string record);
  check_offer(record);
  seq++;
endtask

task automatic offer_peak(hfs_peak_t p);
  peak_valid <= 1'b1;
  peak       <= p;
  offer(peak_record(seq, p));
endtask

// A locked drift report of the head starting start symbols into the frame, offered until the
// unit takes it
task automatic offer_drift(int frame, int start, int end_offset, real angle);
  longint                 re;
  longint                 im;
  logic   [SYM_IDX_W-1:0] first_idx;
  logic   [SYM_IDX_W-1:0] last_idx;
  re        = longint'(1.5e9 * $cos(angle));
  im        = longint'(1.5e9 * $sin(angle));
  first_idx = head_pos(frame) + SYM_IDX_W'(start);
  last_idx  = head_pos(frame) + SYM_IDX_W'(end_offset);
  drift          <= '0;
  drift.locked   <= 1'b1;
  drift.pos      <= first_idx;
  drift.last_idx <= last_idx;
  drift.re       <= DRIFT_SUM_W'(re);
  drift.im       <= DRIFT_SUM_W'(im);
  drift_valid    <= 1'b1;
  @(posedge clk);
  while (!drift_ready) @(posedge clk);
  drift_valid <= 1'b0;
  offer($sformatf(
        "%0d 4 %0d 1 %0d 0 0 0 0 0 0 %0d %0d 0 0 0 0 0 0 0 0 0 0 0 0 0 0",
        seq,
        last_idx,
        first_idx,
        re,
        im
        ));
endtask

task automatic wait_symbol(logic [SYM_IDX_W-1:0] index);
  while ($signed(latest - index) < 0) @(posedge clk);
endtask

task automatic wait_idle();
  while (trk_busy) @(posedge clk);
endtask

// Configuration, model start and reset
function automatic void default_config();
  trk_cfg               = '0;
  trk_cfg.fine_enable   = 1'b1;
  trk_cfg.timing_enable = 1'b1;
  trk_cfg.dpll_shift    = 1;
  trk_cfg.kp_shift      = 1;
  trk_cfg.ki_shift      = 12;
  trk_cfg.apply_offset  = 10'(APPLY_OFFSET);
  trk_cfg.drift_enable  = 1'b1;
endfunction

task automatic start_bench();
  peak_valid   = 1'b0;
  coarse_valid = 1'b0;
  drift_valid  = 1'b0;
  drift        = '0;
  peak         = '0;
  coarse       = '0;
  seq          = 0;
  start_model(trk_cfg, TNCO_NOMINAL, FIRST_SYMBOL);
  repeat (5) @(posedge clk);
  rst_n = 1'b1;
endtask

task automatic check_model_drained();
  int missing;
  missing = hfs_dpi_trk_finish();
  tally.check(missing == 0, $sformatf("every update of the model came out (%0d missing)", missing));
endtask
