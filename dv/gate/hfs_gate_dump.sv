// Trace of a unit test for the gate-level replay, stopped after +gate_stop_ps
`timescale 1ns / 1ps
module hfs_gate_dump;

  longint unsigned stop_ps;

  initial begin
    if (!$value$plusargs("gate_stop_ps=%d", stop_ps)) begin
      $fatal(1, "hfs_gate_dump: no +gate_stop_ps");
    end
    $dumpfile("trace.vcd");
    $dumpvars;
    #(stop_ps * 1ps);
    $finish;
  end

endmodule
