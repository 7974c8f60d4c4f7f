Synthesis, timing and layout
============================

Every unit is synthesized on its own by the stock OpenROAD flow for ASAP7 and
timed by OpenSTA before placement. The whole block is then timed over those
netlists: ``hfs_top`` is synthesized with every unit as a black box, and
OpenSTA links the top netlist with the unit netlists, so every path between
units is timed for real. One flow configuration (``syn/config.mk``) and one
constraint file (``syn/constraints.sdc``) serve every unit, the block and the
layout, and the unit is picked by the make variable ``UNIT``. The RAM wrappers
are built with ``HFS_ASAP7_MACROS`` defined, so an array above 4,096 bits
becomes a tile of fakeram7 or fakeregfile macros and every smaller one stays
in flops.

Running
-------

None of these targets runs in CI, and none is needed by ``make lint test
elab mutants``.

==================== ====================================================================
target               what it does
==================== ====================================================================
``synth``            every unit, then the whole block, and the summary table
``synth-<unit>``     one unit, for example ``make synth-hfs_fft``
``synth-hfs_top``    the top's own logic and the timing of the whole block
``synth-summary``    the summary of the runs already in the build folder
``pnr``              layout of every unit in ``PNR_UNITS``, then the layout table
``pnr-<unit>``       layout of one unit
``pnr-summary``      the layout table of the runs already in the build folder
``gate``             the gate-level reset check of every unit in the list below
``gate-<name>``      one of them (``fe``, ``trk``, ``eq``, ``sched``)
==================== ====================================================================

``HFS_BUILD`` picks the build (``large`` unless set), and the runs land in
``$(BUILD)/synth``, ``$(BUILD)/pnr`` and ``$(BUILD)/gate`` (``synth-small``
and ``pnr-small`` for the small build). The flow is taken from ``FLOW_HOME``
(``/opt/orfs/flow`` unless set) and its parallelism from ``NUM_CORES``.

``make synth`` fails when a unit does not synthesize, when a report that the
summary needs is missing, when a setup or hold slack is negative at either
corner, when an endpoint is left unconstrained, or when a clock domain crossing
is none of the three kinds listed under Constraints. It still runs every unit first and lists
each failure at the end of the summary.

Each unit folder holds the flow's own logs, reports and netlist, and the
timing reports of the run:

============================= =========================================================
file                          content
============================= =========================================================
``synth.log``, ``sta.log``    output of the synthesis and of the timing run
``setup_wc.rpt``, ``_bc``     the 20 worst setup paths at each corner
``hold_wc.rpt``, ``_bc``      the 10 worst hold paths at each corner
``*_violations_*.rpt``        every endpoint with negative slack, per check and corner
``check_setup.rpt``           unconstrained endpoints and other constraint problems
``cdc.rpt``                   every path between the two clocks, with its kind
``timing.txt``                the figures that the summary collects
============================= =========================================================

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
a path straight from an input to an output has 40%. At the top level the
paths between units are timed through both netlists instead, and only the
block's own ports carry these budgets.

The two clocks are asynchronous. We bound every path between them to one core
period with ``set_max_delay`` and drop their hold checks. The bound also keeps
the bits of a gray pointer within one capture edge of each other. The timing
run sorts every crossing into one of three kinds by its start and end point,
and any other crossing fails the run:

========== ==================================================================
kind       rule
========== ==================================================================
sync       ends in a flop of an ``hfs_sync`` chain
handshake  goes from the held word of an ``hfs_hs_sync`` to its destination
fifo       starts in the array of an ``hfs_async_fifo``, read under the
           gray pointers
========== ==================================================================

Before placement the reset nets are a single unbuffered net each, so their
recovery and removal checks are switched off and only data pins are timed.
Wires carry no load either, so the slack here is an upper bound on what the
layout will reach. After routing the resets are timed like any other pin.

Whole-block timing
------------------

A flattened synthesis of ``hfs_top`` did not finish (two runs were stopped
after more than three hours in technology mapping). ``make synth-hfs_top``
therefore synthesizes only the top's own logic, which is the reset
synchronizers, the FIFO flush tracking and the event wiring. read_slang cannot
black-box a module with type parameters, so ``syn/unit_blackboxes.tcl``
elaborates the whole block and empties every unit afterwards, renaming the
instances to the unit's own name (both ``hfs_fe`` instances of the large
build become one box). OpenSTA then reads the unit netlists from
``$(BUILD)/synth/<unit>/``, links the block and times it with the same
constraint file. A unit without a netlist is synthesized first, and a missing
netlist stops the run.

``make synth-hfs_top`` took 4 minutes 53 seconds on this machine with the
unit netlists in place (about 20 seconds of it the top's own synthesis),
while the units themselves took from about 4 to 56 minutes each under load
(``hfs_chest`` the longest). On the large build at commit 89ef941 it gave:

================================ ==========================================
figure                           whole block, large build
================================ ==========================================
cells                            862,625
area                             192,453 um2
macros                           12 x fakeram7_2048x39, 80 x fakeram7_256x32,
                                 30 x fakeram7_128x64, 6 x fakeregfile_128x64
setup slack WC, BC               530.7 ps, 1,209.3 ps
hold slack BC, WC                1.4 ps, 54.9 ps
failing endpoints                0
unconstrained endpoints          0
clock domain crossings           749 (40 sync, 180 handshake, 529 fifo)
unexpected crossings             0
================================ ==========================================

The worst setup path runs from the port ``paddr[6]`` to
``u_regs/shadow_q[1456]``, the same path as in ``hfs_regs`` alone, and the
worst hold path is the reader-table write data of ``hfs_regs``. Every path
between units therefore keeps at least 530.7 ps at WC, including the squarer
path of ``hfs_acq`` from ``corr_value``, which the unit run times behind a
30% port budget.

Results before placement
------------------------

The figures below were measured by ``make synth-<unit>`` for each unit of
the large build, on the RTL of commit 89ef941 (``hfs_trk`` on c2dc4a7, whose
RTL of that unit is the same). Setup and hold are given at the slow corner
(WC: SS, 0.63 V, 100 C) and the fast corner (BC: FF, 0.77 V, 25 C), in ps.
Cells include the macros, and area is the standard-cell and macro area. No
endpoint has negative slack in any unit that ran.

========= ======= ========== ======== ======== ======= ======= ================ ========================================================================================
unit      cells   area (um2) setup WC setup BC hold BC hold WC RAMs in flops   macros
========= ======= ========== ======== ======== ======= ======= ================ ========================================================================================
hfs_fe    17,567  2,275      1364.4   1604.3   30.8    67.2    1 (400 bits)     none
hfs_rsmp  161,201 21,523     678.2    873.6    30.8    33.2    23 (6,128 bits)  none
hfs_corr  178,680 35,381     814.2    1436.3   2.1     2.1     12 (12,546 bits) 4 x fakeram7_2048x39
hfs_acq   49,829  6,847      226.8    690.0    34.6    33.2    9 (2,100 bits)   none
hfs_trk   36,874  5,030      436.7    1159.5   30.8    42.3    3 (2,560 bits)   none
hfs_chest 156,817 26,487     672.7    1027.4   17.1    34.7    none             2 x fakeram7_2048x39
hfs_pnr   21,921  2,648      787.6    1327.0   30.8    34.7    none             none
hfs_fft   64,217  9,138      968.5    1518.3   30.8    62.7    none             none
hfs_eq    60,820  7,715      548.2    1213.5   30.8    34.7    none             none
hfs_sched 27,506  61,357     1074.0   1351.7   2.1     2.1     1 (296 bits)     6 x fakeram7_2048x39, 76 x fakeram7_256x32, 30 x fakeram7_128x64, 4 x fakeregfile_128x64
hfs_regs  69,598  11,772     530.7    1209.3   1.4     44.6    3 (7,248 bits)   4 x fakeram7_256x32, 2 x fakeregfile_128x64
========= ======= ========== ======== ======== ======= ======= ================ ========================================================================================

The worst setup path at WC runs between these points (flop names without the
cell suffix):

========= ==================================================================== ================================
unit      startpoint                                                           endpoint
========= ==================================================================== ================================
hfs_fe    u_fifo.rbin[1]                                                       fifo_rdata[24]
hfs_rsmp  u_mf.acc_q[229]                                                      u_mf.acc_q[263]
hfs_corr  lane_energy[0]                                                       u_lanes.shadow_energy[964]
hfs_acq   corr_value[35]                                                       u_echo.u_metric.square_im[0][30]
hfs_trk   tnco_nominal[0]                                                      tnco_upd[94]
hfs_chest g_lane[0].u_lane.u_topn.entry_valid[2]                               cir_done[8]
hfs_pnr   start_pass                                                           mem[42]
hfs_fft   u_kernel7.s17_3[31]                                                  u_kernel7.p8_4[34]
hfs_eq    cfg[3]                                                               u_mer.level_value[73]
hfs_sched u_taps.u_taps.g_macro.g_row[3].g_col[0].g_128x64.u_ram/rdata_out[36] tap_rd_data[46]
hfs_regs  paddr[6]                                                             shadow_q[1456]
========= ==================================================================== ================================

``hfs_acq`` keeps 226.8 ps, below the 300 ps we keep before placement for
wire load and skew. Its worst paths start at the input port ``corr_value``
(30% of the cycle taken by the input delay) and end in the squarer of the
long-echo scan's power metric (``u_echo.u_metric.square_im``), about 1,580 ps
of logic with no register on the way. The scan has since registered its beats
ahead of the metric, which was not synthesized again. At the top level the
port is driven by ``hfs_corr`` instead of the 30% budget (see below).

The small hold slacks all end on a macro pin, against the macro's hold time.
In ``hfs_corr`` (2.1 ps) the input port ``sym`` drives the write data of a
sample-ring macro directly, in ``hfs_sched`` (2.1 ps) the port ``tap`` drives
the write address of a tap-store macro, in ``hfs_regs`` (1.4 ps) a flop of the
commit walk drives the write data of a reader-table macro, and in
``hfs_chest`` (17.1 ps) a flop drives the enable of a CIR-average macro. They
are left to the hold repair of the layout. Every endpoint of a
clock domain crossing in ``hfs_fe`` (135 endpoints) falls into one of the
three kinds above: 20 synchronizer chains, 90 handshake registers and 25 FIFO
read bits.

Layout
------

``make pnr`` runs the stock flow (floorplan, placement, clock tree, routing
and the final report) on each unit of ``PNR_UNITS`` with the same
configuration and constraints, at 384 MHz for the core clock and 30.4 MHz for
the ADC side of ``hfs_fe``. ``dv/synth/pnr_sta.tcl`` then times the routed
unit with its extracted parasitics and propagated clocks at both corners,
counts signal nets without a routed wire and reports the power at each corner,
and ``dv/synth/pnr_summary.py`` collects these with the router's DRC count and
the final area and utilization into ``pnr_summary.txt``. The target fails on
negative slack at either corner, a DRC violation, an unrouted net or an
unconstrained endpoint.

The units above about 40,000 cells do not fit the memory of this machine
(60,000 cells take 18 GB), so the default list holds only ``hfs_fe``,
``hfs_pnr``, ``hfs_trk`` and ``hfs_sched``. The larger units are to be laid out
by their sub-units, each synthesized as its own top from the same
configuration. The table gives each unit's cells and, as a guide to the split,
the flops of its first-level instances in the unit's netlist (the
combinational cells lose their hierarchy in technology mapping, so they
cannot be counted per instance):

========== ========= ======================================================================
unit       cells     sub-units
========== ========= ======================================================================
hfs_rsmp   161,201   17,394 flops: u_mf 10,373, u_farrow 1,873, u_aa 1,360, own logic
                     1,166, g_derotate[1].u_cordic 1,070, g_derotate[0].u_cordic 835, u_nco
                     717
hfs_chest  156,817   10,434 flops: g_lane[0].u_lane 4,636, g_lane[1].u_lane 4,578,
                     g_lane[1].u_far 439, g_lane[0].u_far 436, own logic 345
hfs_corr   178,680   18,171 flops: u_lanes 12,373, g_ring[0].u_delay 2,080,
                     g_ring[1].u_delay 2,080, own logic 1,620, u_gen_a 9, u_gen_b 9
hfs_regs   69,598    12,723 flops: u_commit 6,289, own logic 3,399, u_snap 3,035
hfs_fft    64,217    7,603 flops: u_kernel7 3,066, u_kernel5 1,651, own logic 918,
                     u_twiddle 766, u_kernel3 549, u_kernel4 250, u_cmul 210, u_scale 114,
                     u_bound 79
hfs_eq     60,820    3,401 flops: own logic 2,683, u_mer 479, u_recip 239
hfs_acq    49,829    6,117 flops: u_echo 1,661, u_lock 1,295, u_peak 1,105, u_metric 701,
                     u_ident 469, u_search 385, u_issue 287, own logic 214
========== ========= ======================================================================

Most of the flops of ``hfs_eq`` sit in its own pipeline, so it has no split
into sub-units that would cover it, and it would need a larger machine.

The layout of ``hfs_fe`` (RTL of c2dc4a7, before the FIFO read-port change)
ran on the stock configuration with the core utilization at 40% and the
placement density at 0.60. The floorplan inserted 1,059 TIEHI cells, one for
the set pin of each of the 1,057 flops with an asynchronous reset, because
ASAP7 has only a set-and-reset flop. After global routing the flow's own
report gave these figures (worst over both corners, global-route parasitics):

============================ ====================
figure                       after global routing
============================ ====================
setup slack                  1,027.9 ps
hold slack                   21.0 ps
hold buffers inserted at CTS 51
instances                    19,139
standard-cell area           2,360 um2
utilization                  41.9%
power                        2.28 mW
============================ ====================

Detailed routing took five passes (3,211 violations after the first, 0 after
the fifth). The routed unit, timed by ``dv/synth/pnr_sta.tcl`` and collected
by ``dv/synth/pnr_summary.py`` (slack in ps, power in mW):

========= ======== ======== ======= ======= === ======== ====== ========== =========== ===== =====
unit      setup WC setup BC hold WC hold BC DRC unrouted cells  cell area  utilization power power
                                                                (um2)                  WC    BC
========= ======== ======== ======= ======= === ======== ====== ========== =========== ===== =====
hfs_fe    1,072.4  1,464.0  29.2    23.1    0   0        19,139 2,360      41.9%       1.28  2.10
========= ======== ======== ======= ======= === ======== ====== ========== =========== ===== =====

It has no macros and no unconstrained endpoint, and every net is routed. The
first version of the timing script crashed openroad right after its first
report, where it queried the worst paths with ``find_timing_paths``, so the
script now reads the slack back from its own reports.

Gate-level reset check
----------------------

``make gate`` simulates a unit's netlist in Icarus Verilog 13 with the
platform's cell models (the RVT files and ``empty.v``) and our own macro models
(``syn/asap7_fakeram_models.sv``). The stimulus is the unit test itself: the
test's RTL run under Verilator writes a trace of the unit's ports up to a set
time, and ``dv/gate/replay.py`` turns the trace into an Icarus testbench that
drives the netlist with the same inputs from power-on, where every flop is
unknown. Non-clock inputs are applied one step after the edge at which the RTL
run changed them, so both runs sample the same values. Before every rising
clock edge, once every reset has been asserted and released, each output must
be known and equal to the RTL run's value. The RTL run itself starts from
random register values, so an output that the netlist leaves unknown is a flop
without reset that reaches the output before it is written.

The netlist must come from the same tree as the test. ``make gate`` takes it
from ``$(BUILD)/synth`` and synthesizes the unit first where it is missing, so
a netlist left from older RTL must be removed (or the unit synthesized again)
before the check.

The netlists are those of the large build at commit 89ef941 (the front end,
the equalizer and the tracking loops are the same in both builds). Each test
replays the stretch given below, and cycles counts the checked clock edges:

========== ================================== ======= ========================================
test       stimulus                           cycles  result
========== ================================== ======= ========================================
gate-fe    ``fe_bittrue``, first 40 us        16,270  pass
gate-eq    ``eq_large``, first 60 ns          25      fail, ``out_word`` unknown
gate-sched ``sched_own``, first 100 us        9,995   fail, ``m_axis_tdata``, ``m_axis_tuser``
                                                      and ``fft_scr_rdata`` unknown
gate-trk   ``corr_vectors_two``, first 200 us none    stopped before the end
========== ================================== ======= ========================================

The equalizer run replayed only 30 cycles, because its stretch was first set
in the wrong time unit. The target now replays 30,000 cycles, which has not
been run.

The check found flops without reset that reach an output in three units. The
read port of ``hfs_async_fifo`` showed the unreset array on ``fifo_rdata`` for
287 cycles after reset, and the last stage of the equalizer pipeline showed
unknown bits on ``out_word`` (every checked cycle of the short run). Both
ports now read zero while their valid is low (commits 89ef941 and e019d7c).
``gate-fe`` passes on the front end's new netlist, and the equalizer was not
checked again after its change. In ``hfs_sched`` the output stage registers
reach ``m_axis_tdata`` and ``m_axis_tuser`` while TVALID is low, and the
scratch macro's read data reaches ``fft_scr_rdata`` before its first read.
Neither is fixed yet.

What was not run
----------------

All figures here come from the large build. The small build was not
synthesized or timed in this run, neither unit by unit nor as a whole block,
and the whole-block figures above are for the large build only.
No unit of the small build was laid out.

Of the layouts only ``hfs_fe`` was completed. ``hfs_sched`` had just
started, and ``hfs_pnr`` and ``hfs_trk`` were queued behind it, so the hold
slack of 1.4 to 2.1 ps before placement in ``hfs_corr``, ``hfs_sched`` and
``hfs_regs`` (an input port or a flop driving a macro pin directly) has not
been seen after routing. None of the sub-unit layouts was run, and the sub-unit
cell counts were not measured.

The gate-level check of ``hfs_trk`` was stopped before it ended, the
equalizer's was not run over its full stretch, and no unit beyond the four
above was checked. No top-level test was run on a netlist.
