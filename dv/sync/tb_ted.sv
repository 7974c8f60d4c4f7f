// Timing error detector of hfs_trk on correlations of generated heads
module tb_ted;
  import hfs_pkg::*;

  localparam hfs_cfg_t CFG = HFS_CFG_SMALL;
  localparam longint unsigned TNCO_NOMINAL = 64'd2158845995;
  localparam int unsigned REPORT_SPACING = 1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Unit under test
  hfs_trk_cfg_t       cfg;
  logic               sym_valid;
  hfs_sym_meta_t      sym_meta;
  logic               coarse_valid;
  hfs_coarse_meas_t   coarse;
  logic               coarse_done;
  hfs_coarse_result_t coarse_result;
  logic               peak_valid;
  hfs_peak_t          peak;
  logic               busy;
  logic               cnco_valid;
  hfs_cnco_upd_t      cnco_upd;
  logic               tnco_valid;
  hfs_tnco_upd_t      tnco_upd;
  hfs_trk_status_t    status;
  logic               deadline_miss;
  logic               deadline_error;

  hfs_trk #(
      .CFG(CFG)
  ) u_trk (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .tnco_nominal  (TNCO_W'(TNCO_NOMINAL)),
      .sym_valid     (sym_valid),
      .sym_meta      (sym_meta),
      .coarse_valid  (coarse_valid),
      .coarse        (coarse),
      .coarse_done   (coarse_done),
      .coarse_result (coarse_result),
      .peak_valid    (peak_valid),
      .peak          (peak),
      .busy          (busy),
      .cnco_valid    (cnco_valid),
      .cnco_upd      (cnco_upd),
      .tnco_valid    (tnco_valid),
      .tnco_upd      (tnco_upd),
      .status        (status),
      .deadline_miss (deadline_miss),
      .deadline_error(deadline_error)
  );

  // One report per head: the phase step at full proportional gain is the detector output
  // times 2^15, exact for every output
  initial begin
    string  run_dir;
    string  header;
    int     in_file;
    int     out_file;
    int     id;
    int     head;
    longint re;
    longint im;
    longint early_re;
    longint early_im;
    longint late_re;
    longint late_im;
    longint early;
    longint on_time;
    longint late;
    int     reports;
    int     waits;
    int     failures;

    if (!$value$plusargs("dir=%s", run_dir)) run_dir = ".";
    cfg               = '0;
    cfg.timing_enable = 1'b1;
    cfg.kp_shift      = '0;
    cfg.ki_shift      = 5'd20;
    sym_valid         = 1'b0;
    sym_meta          = '0;
    coarse_valid      = 1'b0;
    coarse            = '0;
    peak_valid        = 1'b0;
    peak              = '0;
    reports           = 0;
    failures          = 0;

    in_file           = $fopen({run_dir, "/ted_in.txt"}, "r");
    out_file          = $fopen({run_dir, "/ted_out.txt"}, "w");
    if (in_file == 0 || out_file == 0) begin
      $display("RESULT: FAIL tb_ted cannot open the vector files in %s", run_dir);
      $finish;
    end
    void'($fgets(header, in_file));
    $fwrite(out_file, "# case head delta\n");

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    while ($fscanf(
        in_file,
        " %d %d %d %d %d %d %d %d %d %d %d",
        id,
        head,
        re,
        im,
        early_re,
        early_im,
        late_re,
        late_im,
        early,
        on_time,
        late
    ) == 11) begin
      peak                <= '0;
      // Paired like a locked head, so that no report restarts the timing settling
      peak.pair           <= 1'b1;
      peak.last_idx       <= SYM_IDX_W'(reports * REPORT_SPACING + 100);
      peak.pos            <= SYM_IDX_W'(reports * REPORT_SPACING);
      peak.pos_next       <= SYM_IDX_W'(reports * REPORT_SPACING);
      peak.early          <= PEAK_POWER_W'(early);
      peak.on_time        <= PEAK_POWER_W'(on_time);
      peak.late           <= PEAK_POWER_W'(late);
      peak.value[0]       <= '{re: CORR_ACC_W'(re), im: CORR_ACC_W'(im)};
      peak.value_next[0]  <= '{re: CORR_ACC_W'(re), im: CORR_ACC_W'(im)};
      peak.value_early[0] <= '{re: CORR_ACC_W'(early_re), im: CORR_ACC_W'(early_im)};
      peak.value_late[0]  <= '{re: CORR_ACC_W'(late_re), im: CORR_ACC_W'(late_im)};
      peak_valid          <= 1'b1;
      @(posedge clk);
      peak_valid <= 1'b0;

      waits = 0;
      while (!tnco_valid && waits < 1000) begin
        @(posedge clk);
        waits++;
      end
      if (!tnco_valid) begin
        $display("ERROR: no timing update for case %0d head %0d", id, head);
        failures++;
      end else begin
        $fwrite(out_file, "%0d %0d %0d\n", id, head, $signed(tnco_upd.phase_step) >>> 15);
      end
      while (busy) @(posedge clk);
      reports++;
    end
    $fclose(in_file);
    $fclose(out_file);

    if (reports == 0 || failures != 0 || deadline_error) begin
      $display("RESULT: FAIL tb_ted %0d reports, %0d without an update", reports, failures);
    end else begin
      $display("tb_ted: %0d reports, one timing update each", reports);
    end
    $finish;
  end

endmodule
