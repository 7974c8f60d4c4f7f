// Bit-true tracking loops of the model over DPI, for the testbenches of hfs_trk
package hfs_trk_model_pkg;

  // A core reset starts the model again. Each call returns -1, after the model has printed why,
  // when it cannot follow.
  import "DPI-C" function int hfs_dpi_trk_start(
    input int     fine_enable,
    input int     timing_enable,
    input int     dpll_shift,
    input int     kp_shift,
    input int     ki_shift,
    input int     nco_hold,
    input longint nco_hold_freq,
    input int     apply_offset,
    input int     nominal,
    input int     narrow_shift,
    input int     narrow_after,
    input int     drift_enable,
    input int     first_symbol
  );

  // Measurements in the order the unit takes them, as trk_in.txt records. The model reads one
  // only when it needs its updates, so a lost report can still be taken back.
  import "DPI-C" function int hfs_dpi_trk_offer(input string record);

  import "DPI-C" function int hfs_dpi_trk_lost();

  // 0 when the update is the expected one, 1 with the expected values when it is not
  import "DPI-C" function int hfs_dpi_trk_update(
    input  int     kind,
    input  int     apply_at,
    input  longint value,
    input  longint step,
    input  int     n,
    output int     want_kind,
    output int     want_apply_at,
    output longint want_value,
    output longint want_step
  );

  // 0 when the next expected update may be skipped at symbol n, 1 when it is in time or an
  // alias move
  import "DPI-C" function int hfs_dpi_trk_miss(
    input  int n,
    output int want_kind,
    output int want_apply_at
  );

  // Expected updates that never came
  import "DPI-C" function int hfs_dpi_trk_finish();

  function automatic string update_name(int kind);
    if (kind == 0) return "carrier";
    return "timing";
  endfunction

  int updates_checked = 0;
  int skips_checked = 0;

  // An update as it leaves the unit, with n the latest symbol index sent to it
  function automatic void check_update(int kind, logic [31:0] apply_at, longint value, longint step,
                                       int n);
    int     status;
    int     want_kind;
    int     want_apply_at;
    longint want_value;
    longint want_step;
    status = hfs_dpi_trk_update(kind, int'(apply_at), value, step, n, want_kind, want_apply_at,
                                want_value, want_step);
    if (status < 0) begin
      string name = update_name(kind);
      $fatal(1, "%s update for symbol %0d with no measurement left to explain it", name, apply_at);
    end
    if (status != 0) begin
      $fatal(1, "update %0d: %s at %0d, value %0d, step %0d; the model gives %s at %0d, %0d, %0d",
             updates_checked, update_name(kind), apply_at, value, step, update_name(want_kind),
             want_apply_at, want_value, want_step);
    end
    updates_checked++;
  endfunction

  // A deadline miss pulse at symbol n
  function automatic void check_miss(int n);
    int status;
    int want_kind;
    int want_apply_at;
    status = hfs_dpi_trk_miss(n, want_kind, want_apply_at);
    if (status < 0) $fatal(1, "deadline miss at symbol %0d with no update expected", n);
    if (status != 0) begin
      $fatal(1, "deadline miss at symbol %0d; the model gives a %s update for symbol %0d in time",
             n, update_name(want_kind), want_apply_at);
    end
    skips_checked++;
  endfunction

  // The model restarts with the unit, at symbol first_symbol
  function automatic void start_model(hfs_pkg::hfs_trk_cfg_t cfg, longint unsigned nominal,
                                      int first_symbol);
    if (hfs_dpi_trk_start(
            cfg.fine_enable,
            cfg.timing_enable,
            cfg.dpll_shift,
            cfg.kp_shift,
            cfg.ki_shift,
            cfg.nco_hold,
            longint'(cfg.nco_hold_freq),
            cfg.apply_offset,
            int'(nominal),
            cfg.narrow_shift,
            cfg.narrow_after,
            cfg.drift_enable,
            first_symbol
        ) != 0) begin
      $fatal(1, "the tracking model does not take this configuration");
    end
  endfunction

  function automatic void check_offer(string record);
    if (hfs_dpi_trk_offer(record) != 0) $fatal(1, "measurement refused by the model: %s", record);
  endfunction

  function automatic void check_lost(int n);
    if (hfs_dpi_trk_lost() != 0) $fatal(1, "lost report at symbol %0d with nothing to drop", n);
  endfunction

endpackage
