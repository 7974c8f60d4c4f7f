// Check tally, random draws and reset stepping shared by the unit testbenches
`ifndef HFS_TB_CHECK_PKG_SVH
`define HFS_TB_CHECK_PKG_SVH

package hfs_tb_check_pkg;

  int checks = 0;
  int failures = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      if (failures <= 10) $display("%t check failed: %s", $realtime, what);
    end
  endfunction

  function automatic real fabs(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic real uniform();
    return (real'($urandom) + 0.5) / 4294967296.0;
  endfunction

  function automatic real gauss();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * 3.14159265358979 * uniform());
  endfunction

  // Called once a cycle: a request holds the raw reset low for that many cycles. Returns 1 in
  // the cycle that starts a reset.
  function automatic bit step_reset(ref int hold, ref int request, ref logic raw_n);
    if (hold > 0) begin
      hold--;
      if (hold == 0) raw_n = 1'b1;
    end else if (request > 0) begin
      hold    = request;
      request = 0;
      raw_n   = 1'b0;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Called once a cycle: 1 in the first cycle out of reset
  function automatic bit reset_ended(ref bit seen, input logic rst_n);
    bit first;
    first = rst_n && !seen;
    seen  = rst_n;
    return first;
  endfunction

endpackage

`endif
