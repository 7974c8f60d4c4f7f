Synthesis and timing
====================

Every unit of the large build is synthesized on its own by the stock OpenROAD
flow for ASAP7 and then timed by OpenSTA before placement. One flow
configuration (``syn/config.mk``) and one constraint file
(``syn/constraints.sdc``) serve every unit, and the unit is picked by the make
variable ``UNIT``. The RAM wrappers are built with ``HFS_ASAP7_MACROS``
defined, so an array above 4,096 bits becomes a tile of fakeram7 or
fakeregfile macros and every smaller one stays in flops.

Running
-------

``make synth`` synthesizes the units one after the other into
``build/synth/<unit>/``, times each and writes the table below to
``build/synth/summary.txt``. It is not part of ``make test``. The units take
from under a minute to about 20 minutes each, and the list ends with
``hfs_top``, which takes far longer (see Results). A single unit runs with
``make synth-<unit>`` (for example ``make synth-hfs_fft``), a subset with
``make synth SYNTH_UNITS="hfs_fft hfs_eq"``, and ``make synth-summary``
rebuilds the summary from the units already in ``build/synth``. The flow is
taken from ``FLOW_HOME`` (``/opt/orfs/flow`` unless set) and its parallelism
from ``NUM_CORES``, which defaults to the machine's core count.

The target fails when a unit does not synthesize, when a report that the
summary needs is missing, when any setup or hold slack is negative, or when
an endpoint is left unconstrained. It still runs every unit first and lists
each failure at the end of the summary.

Each unit directory holds the flow's own logs, reports and netlist, and the
timing reports of the run:

======================== ==========================================================
file                     content
======================== ==========================================================
``synth.log``            output of the flow's synthesis steps
``sta.log``              output of the timing run
``setup.rpt``            the 20 worst setup paths at the slow corner, full detail
``setup_violations.rpt`` every endpoint with negative setup slack
``hold.rpt``             the 10 worst hold paths at the fast corner
``check_setup.rpt``      unconstrained endpoints and other constraint problems
``cdc.rpt``              every endpoint of a path between the two clock domains
``timing.txt``           the figures that the summary collects
======================== ==========================================================

Constraints
-----------

The core clock runs at 384 MHz (2,604 ps) and the ADC clock at 30.4 MHz
(32,890 ps). A unit with only the core clock calls it ``clk``. In ``hfs_fe``
the port ``clk`` carries the ADC clock and ``core_clk`` the core clock, and
``hfs_top`` has ``clk_core`` and ``clk_adc``. In both the clocks are named
``clk_core`` and ``clk_adc``, and the constraint file tells the cases apart by
the ports it finds.

Every other port gets a minimum and a maximum delay against the clock of its
own domain:

=============== ============= =========================================
delay           of the period  meaning
=============== ============= =========================================
input, maximum  30%           neighbor's launch and output logic
input, minimum  2%            neighbor's fastest clock-to-output
output, maximum 30%           neighbor's input logic and setup
output, minimum 0%            neighbor's hold, taken as zero
=============== ============= =========================================

A path from a register to an output port therefore has 70% of the cycle, and
a path straight from an input to an output has 40%. At the top level the real
paths between units are timed instead.

The two clocks are asynchronous. We bound every path between them to one core
period with ``set_max_delay`` and drop their hold checks, because each
crossing ends in the first flop of an ``hfs_sync`` chain or in a register that
the handshake or the FIFO pointers hold steady. The bound also keeps the bits
of a gray pointer within one capture edge of each other. STA cannot tell a
crossing through a synchronizer from one that bypasses it, so every crossing
endpoint is listed in ``cdc.rpt`` to be checked by eye.

Before placement the reset nets are a single unbuffered net each, so their
recovery and removal checks are switched off and only data pins are timed.
Wires carry no load either, so the slack here is an upper bound on what the
layout will reach.

Results
-------

The figures below were measured by ``make synth``, each unit by its own
``make synth-<unit>`` step and the table by ``make synth-summary``. Each row
comes from the latest run of its unit, on the RTL as it stood when that run
started. Setup is
taken at the slow corner (SS, 0.63 V, 100 C) and hold at the fast corner (FF,
0.77 V, 25 C). Cells include the macros, and area is the standard-cell and
macro area. The arrays column counts the arrays that yosys kept as memories,
RAMs built from flops and ROMs built from logic. Failing counts the endpoints
with negative setup slack.

========= ======= ========== ========== ======= ========= ======================== ========================================================================================
unit      cells   area (um2) setup (ps) failing hold (ps) arrays in flops or logic macros
========= ======= ========== ========== ======= ========= ======================== ========================================================================================
hfs_fe    17,445  2,261      1412.3     0       30.8      1 RAM (400 bits)         none
hfs_rsmp  161,201 21,523     678.2      0       30.8      23 RAM (6128 bits)       none
hfs_corr  122,516 22,000     881.4      0       2.1       11 RAM (9218 bits)       2 x fakeram7_2048x39
hfs_acq   49,575  6,790      300.0      0       35.6      9 RAM (1332 bits)        none
hfs_trk   36,874  5,030      436.7      0       30.8      3 RAM (2560 bits)        none
hfs_chest 157,234 26,514     668.2      0       13.1      none                     2 x fakeram7_2048x39
hfs_pnr   21,921  2,648      787.6      0       30.8      none                     none
hfs_fft   64,217  9,138      968.5      0       30.8      30 ROM (24320 bits)      none
hfs_eq    60,820  7,715      548.2      0       30.8      1 ROM (960 bits)         none
hfs_sched 27,506  61,357     1074.0     0       2.1       1 RAM (296 bits)         6 x fakeram7_2048x39, 76 x fakeram7_256x32, 30 x fakeram7_128x64, 4 x fakeregfile_128x64
hfs_regs  69,598  11,772     530.7      0       1.4       3 RAM (7248 bits)        4 x fakeram7_256x32, 2 x fakeregfile_128x64
hfs_top   stopped
========= ======= ========== ========== ======= ========= ======================== ========================================================================================

The ``hfs_acq`` row was taken before its last two edits (a registered
due-index compare in ``hfs_acq_lock``), which were not synthesized again.

The worst setup path of each unit runs between these points (flop names
without the cell suffix):

========= ======================================= ======================================
unit      startpoint                              endpoint
========= ======================================= ======================================
hfs_fe    u_fifo.rbin[1]                          fifo_rdata[24]
hfs_rsmp  u_mf.acc_q[229]                         u_mf.acc_q[263]
hfs_corr  lane_energy[2]                          u_lanes.lane_energy[10][39]
hfs_acq   cfg[77]                                 u_issue.issue_first[31]
hfs_trk   tnco_nominal[0]                         tnco_upd[94]
hfs_chest g_lane[1].u_lane.u_topn.entry_valid[1]  cir_done[8]
hfs_pnr   start_pass                              mem[42]
hfs_fft   u_kernel7.s17_3[31]                     u_kernel7.p8_4[34]
hfs_eq    cfg[3]                                  u_mer.level_value[73]
hfs_sched u_taps.u_taps (macro output)            tap_rd_data[46]
hfs_regs  paddr[6]                                shadow_q[1456]
========= ======================================= ======================================

``hfs_acq`` first missed setup by 264 ps on a path from its configuration port
to ``corr_req.first``, which ran through the sum ``pre_len + post_len - margin``
and a 32-bit add with no register on the way. The request offsets are now
registered. With the head-phase identification, the MER rule and the mode
commit it missed by 242 ps again, on paths from ``cfg``, ``mode_commit`` and
the MER inputs through the state decision to ``corr_flush``. The limits and
geometry it takes from ``cfg``, the commit pulse, the MER report, the answer
of ``hfs_trk`` and the ratios of ``hfs_acq_metric`` are now registered, and
the row above is the run after that change and after the unit was split into
four files, which made the synthesized logic restructure the ``state_change``
buffer tree and cost 38 ps. The worst stage of ``hfs_trk``, a barrel shift and
two 32-bit adds with 131 ps of slack, is now spread over three states. The hold slack of 2.1 ps in ``hfs_corr``
and ``hfs_sched`` is an input port that drives a macro pin directly (write
data in ``hfs_corr``, write address in ``hfs_sched``), against the macro's
hold time of 50 ps.

``hfs_regs`` dropped from 19,044 to 11,772 um2 when the phase-table banks,
the shifts and the reader copies moved into RAMs. The slip indices fill
exactly 4,096 bits and stay in flops, with the ``hit`` and ``ambiguous`` bits
that a mode commit clears at once. Its hold slack of 1.4 ps is a flop that
drives the write data of a reader-table macro. In ``hfs_sched`` the events
are now registered. On the netlist of ``make synth-hfs_sched``,
``find_timing_paths -from m_axis_tready -to [all_outputs] -unconstrained``
finds no path, and the port's only endpoints are the skid buffer's count and
read pointer, with 1,669 ps of slack.

Every endpoint of a clock domain crossing in ``hfs_fe`` (135 endpoints) lies
in an ``hfs_sync`` chain, in the destination register of an ``hfs_hs_sync``,
or on ``fifo_rdata``, which the asynchronous FIFO reads from its ADC-side
array under the gray pointers.

``hfs_top`` was run in both builds (``make synth-hfs_top`` with ``HFS_BUILD``
small and large). Coarse synthesis took about 70 minutes under a loaded
machine, and both runs were still in ABC technology mapping of the flattened
block more than three hours later, when they were stopped, so the whole block
has not been timed. The units add up to about 830,000 cells (the front end
counts twice). A hierarchical synthesis, which maps each unit on its own, is
the next run to try.

What was not run
----------------

Placement, clock tree synthesis and routing (``make pnr``) are not part of
this run, so no figure above includes wire load, clock skew or the buffering
of high-fanout nets. The small build, the synthesis of ``hfs_top`` to the end
and a gate-level simulation of the netlists were not run either.
