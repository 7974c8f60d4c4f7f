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
``synth-<part>``     one sub-unit of ``SYNTH_PARTS`` as its own top, for example
                     ``make synth-hfs_corr_lanes``
``synth-hfs_top``    the top's own logic and the timing of the whole block
``synth-summary``    the summary of the runs already in the build folder
``pnr``              layout of every unit in ``PNR_UNITS``, then the layout table
``pnr-<unit>``       layout of one unit or sub-unit
``pnr-summary``      the layout table of the runs already in the build folder
``gate``             the gate-level reset check of every unit in the list below
``gate-<name>``      one of them (``fe``, ``trk``, ``eq``, ``sched``, ``pnr``, ``regs``)
==================== ====================================================================

``HFS_BUILD`` picks the build (``large`` unless set), and the runs land in
``$(BUILD)/synth``, ``$(BUILD)/pnr`` and ``$(BUILD)/gate`` (``synth-small``
and ``pnr-small`` for the small build). The flow is taken from ``FLOW_HOME``
(``/opt/orfs/flow`` unless set) and its parallelism from ``NUM_CORES``. A
sub-unit takes the build's configuration through its ``CFG`` parameter,
except ``hfs_chest_lane``, whose tap count defaults to that of the large
build, so its small-build run does not match its instance.

``make synth`` fails when a unit does not synthesize, when a report that the
summary needs is missing, when a setup or hold slack is negative at either
corner, when an endpoint is left unconstrained, or when a clock domain crossing
is none of the three kinds listed under Constraints. It still runs every unit
first and lists each failure at the end of the summary.

Each unit folder holds the flow's own logs, reports and netlist, and the
timing reports of the run:

=============================== =========================================================
file                            content
=============================== =========================================================
``synth.log``, ``sta.log``      output of the synthesis and of the timing run
``setup_wc.rpt``, ``_bc``       the 20 worst setup paths at each corner
``hold_wc.rpt``, ``_bc``        the 10 worst hold paths at each corner
``hold_macro_wc.rpt``, ``_bc``  the 10 worst hold paths that end on a macro input pin
``*_violations_*.rpt``          every endpoint with negative slack, per check and corner
``check_setup.rpt``             unconstrained endpoints and other constraint problems
``cdc.rpt``                     every path between the two clocks, with its kind
``timing.txt``                  the figures that the summary collects
=============================== =========================================================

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


Results before placement
------------------------

Setup and hold are given at the slow corner (WC: SS, 0.63 V, 100 C) and the
fast corner (BC: FF, 0.77 V, 25 C), in ps. Cells include the macros, and area
is the standard-cell and macro area. Every figure was measured by ``make
synth-<unit>`` on the RTL of the commit named with it, and no endpoint has
negative slack in any unit that ran.

The large build:

========= ======= ======= ========== ======== ======== ======= ======= ================ ========================================================================================
unit      RTL     cells   area (um2) setup WC setup BC hold BC hold WC RAMs in flops    macros
========= ======= ======= ========== ======== ======== ======= ======= ================ ========================================================================================
hfs_fe    89ef941 17,567  2,275      1364.4   1604.3   30.8    67.2    1 (400 bits)     none
hfs_rsmp  89ef941 161,201 21,523     678.2    873.6    30.8    33.2    23 (6,128 bits)  none
hfs_corr  89ef941 178,680 35,381     814.2    1436.3   2.1     2.1     12 (12,546 bits) 4 x fakeram7_2048x39
hfs_acq   89ef941 49,829  6,847      226.8    690.0    34.6    33.2    9 (2,100 bits)   none
hfs_trk   c2dc4a7 36,874  5,030      436.7    1159.5   30.8    42.3    3 (2,560 bits)   none
hfs_chest 89ef941 156,817 26,487     672.7    1027.4   17.1    34.7    none             2 x fakeram7_2048x39
hfs_pnr   89ef941 21,921  2,648      787.6    1327.0   30.8    34.7    none             none
hfs_fft   89ef941 64,217  9,138      968.5    1518.3   30.8    62.7    none             none
hfs_eq    600052e 61,441  7,762      614.5    1247.0   30.8    34.7    none             none
hfs_sched b012a9a 29,349  64,227     1069.1   1348.7   2.1     2.1     1 (296 bits)     6 x fakeram7_2048x39, 84 x fakeram7_256x32, 30 x fakeram7_128x64, 4 x fakeregfile_128x64
hfs_regs  89ef941 69,598  11,772     530.7    1209.3   1.4     44.6    3 (7,248 bits)   4 x fakeram7_256x32, 2 x fakeregfile_128x64
========= ======= ======= ========== ======== ======== ======= ======= ================ ========================================================================================

The RTL of ``hfs_corr``, ``hfs_acq``, ``hfs_trk``, ``hfs_chest``, ``hfs_pnr``
and ``hfs_regs`` has changed since their rows were measured, and so has the
shared package (which alone took ``hfs_sched`` from 116 to 124 macros), so
every row of 89ef941 is older than the tree. The front end is the same in
both builds, and its row is confirmed on 600052e by the small build below.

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
hfs_eq    cfg[3]                                                               u_mer.level_value[74]
hfs_sched u_taps.u_taps.g_macro.g_row[3].g_col[0].g_128x64.u_ram/rdata_out[36] tap_rd_data[46]
hfs_regs  paddr[6]                                                             shadow_q[1456]
========= ==================================================================== ================================

The small build, every unit on 600052e:

========= ======= ========== ======== ======== ======= ======= =============== ========================================================================================
unit      cells   area (um2) setup WC setup BC hold BC hold WC RAMs in flops   macros
========= ======= ========== ======== ======== ======= ======= =============== ========================================================================================
hfs_fe    17,567  2,275      1364.4   1604.3   30.8    67.2    1 (400 bits)    none
hfs_rsmp  86,663  11,598     716.5    932.7    30.8    33.2    14 (3,312 bits) none
hfs_corr  100,662 19,136     748.4    1383.4   2.1     2.1     11 (6,945 bits) 2 x fakeram7_2048x39
hfs_acq   58,648  7,944      287.1    685.2    32.2    33.2    15 (2,034 bits) none
hfs_trk   40,986  5,652      301.6    1100.1   30.8    54.1    3 (2,560 bits)  none
hfs_chest 89,788  14,705     836.0    1013.3   15.6    33.2    2 (960 bits)    1 x fakeram7_2048x39
hfs_pnr   34,802  4,083      751.2    1313.4   30.8    34.7    none            none
hfs_fft   64,217  9,138      968.5    1518.3   30.8    62.7    none            none
hfs_eq    44,283  5,614      661.8    1268.7   30.8    34.7    none            none
hfs_sched 23,133  41,616     1007.5   1314.8   2.1     2.1     1 (296 bits)    4 x fakeram7_2048x39, 42 x fakeram7_256x32, 30 x fakeram7_128x64, 1 x fakeregfile_128x64
hfs_regs  65,368  11,007     536.3    1211.9   2.2     44.6    3 (5,744 bits)  4 x fakeram7_256x32, 2 x fakeregfile_128x64
========= ======= ========== ======== ======== ======= ======= =============== ========================================================================================

``hfs_fe`` and ``hfs_fft`` are the same in both builds, and their rows match
the large ones exactly. In the small build only ``hfs_acq`` keeps less than
the 300 ps we keep before placement. ``hfs_trk`` keeps 301.6 ps on the path
from the port ``tnco_nominal`` through the rate add into ``tnco_upd``, which
later RTL registers (see below).

Newer commits
~~~~~~~~~~~~~

The margin work on ``hfs_acq`` and ``hfs_trk`` was synthesized again on
bff8746, which holds the registered correlator beats of ``hfs_acq``
(b6a1b55) and the last tracking change (262bcb7). The small build of
``hfs_acq`` was also run on a019f57, and ``hfs_regs`` on a8a69fa, which
holds the read enables of its reader tables:

========= ===== ======= ====== ========== ======== ======== ======= ======= =========================================
unit      build RTL     cells  area (um2) setup WC setup BC hold BC hold WC target
========= ===== ======= ====== ========== ======== ======== ======= ======= =========================================
hfs_acq   large bff8746 68,571 9,429      358.6    732.2    32.2    33.2    ``make synth-hfs_acq``
hfs_acq   small bff8746 55,140 7,547      225.0    645.3    32.2    33.2    ``make synth-hfs_acq HFS_BUILD=small``
hfs_acq   small a019f57 55,020 7,538      231.3    671.0    32.2    33.2    ``make synth-hfs_acq HFS_BUILD=small``
hfs_trk   large bff8746 40,600 5,634      464.8    1279.3   30.8    33.2    ``make synth-hfs_trk``
hfs_regs  large a8a69fa 70,250 11,857     474.4    1194.4   2.0     52.6    ``make synth-hfs_regs``
========= ===== ======= ====== ========== ======== ======== ======= ======= =========================================

In the large build the worst path of ``hfs_acq`` now runs from the port
``cfg[236]`` into ``u_lock.peak[516]``. In the small build it runs from the
port ``cfg[172]`` (the ``coarse_bypass`` bit of the acquisition
configuration) straight to the output port ``corr_flush``, through a dozen
gates and a six-stage buffer tree, and keeps only 225.0 ps of the 40% that a
port-to-port path has. a019f57 registers ``coarse_bypass``, and the small
build then keeps 231.3 ps on a path from the input ``tbl_rsp[2]`` (the
phase-table answer, behind the 30% input budget) through the base offset
and the alias side choice of ``u_issue`` into ``u_issue.alias_late``, about
1,240 ps of logic. Both small figures stay below the 300 ps we keep. The
worst path of ``hfs_trk`` now runs from
``peak_q[450]`` through the detector's power shift and the multiply by the
detector gain into ``dividend[36]``. ``hfs_acq`` now has 68,571 cells in the
large build, above the 60,000 that a layout on this machine can take. The
worst setup path of ``hfs_regs`` runs from ``paddr[15]`` to
``u_commit.nonzero_q[162]``, and its worst hold path is still a flop of the
commit walk (``u_commit.lookup_state_q[0]``) driving the write data of the
``u_acq_table`` macro.

On 89ef941 ``hfs_acq`` kept 226.8 ps in the large build, below the 300 ps we
keep before placement for wire load and skew. Its worst paths started at the
input port ``corr_value`` (30% of the cycle taken by the input delay) and
ended in the squarer of the long-echo scan's power metric
(``u_echo.u_metric.square_im``), about 1,580 ps of logic with no register on
the way. The scan has since registered its beats ahead of the metric. On
600052e the small build keeps 287.1 ps, and its worst path now runs from the
input port ``sym_valid`` straight to the output port ``corr_flush``, about
754 ps of gates and a five-stage buffer tree that only has the 40% of a
port-to-port path. The squarer path from ``corr_value`` comes second. At the
top level both ports face other units instead of the budgets (see below).

The small hold slacks end on a macro pin, against the macro's 50 ps hold
time, because a port or a flop drives the pin with no logic between. The
minimum input delay of a port is 2% of the cycle (52.1 ps), which leaves
2.1 ps (BC and WC alike, because the macro models carry one corner):

========= ======= ======= ====== ================================== ===============================================
unit      build   RTL     hold   startpoint                         endpoint
========= ======= ======= ====== ================================== ===============================================
hfs_corr  large   89ef941 2.1    port ``sym``                       write data of a sample-ring macro
hfs_corr  small   600052e 2.1    port ``sym[0]``                    ``g_ring[0].u_ring`` macro, pin ``wd_in[0]``
hfs_sched large   b012a9a 2.1    port ``tap[48]``                   ``u_taps`` tap-store macro, pin ``waddr_in[0]``
hfs_sched small   600052e 2.1    port ``tap[48]``                   ``u_taps`` tap-store macro, pin ``waddr_in[0]``
hfs_regs  large   89ef941 1.4    a flop of the commit walk          write data of a reader-table macro
hfs_regs  large   a8a69fa 2.0    ``u_commit.lookup_state_q[0]``     ``u_commit.u_acq_table`` macro, pin ``wd_in[9]``
hfs_regs  small   600052e 2.2    ``u_commit.lookup_state_q[5]``     ``u_commit.u_acq_table`` macro, pin ``wd_in[14]``
hfs_chest large   89ef941 17.1   a flop                             enable of a CIR-average macro
hfs_chest small   600052e 15.6   ``g_lane[0].u_lane.write_valid``   ``u_average`` macro, pin ``ce_in``
========= ======= ======= ====== ================================== ===============================================

They are left to the hold repair of the layout. Every endpoint of a clock
domain crossing in ``hfs_fe`` (135 endpoints) falls into one of the three
kinds above: 20 synchronizer chains, 90 handshake registers and 25 FIFO read
bits.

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
while the units themselves took from about 2 to 56 minutes each under load
(``hfs_chest`` the longest). The large build was timed on the unit netlists
of 89ef941 and the small build on those of 600052e (``make synth-hfs_top
HFS_BUILD=small``, after every unit of that build):

================================ ============================================ ============================================
figure                           large build, 89ef941                         small build, 600052e
================================ ============================================ ============================================
cells                            862,625                                      626,135
area                             192,453 um2                                  132,771 um2
macros                           12 x fakeram7_2048x39,                       7 x fakeram7_2048x39,
                                 80 x fakeram7_256x32,                        46 x fakeram7_256x32,
                                 30 x fakeram7_128x64,                        30 x fakeram7_128x64,
                                 6 x fakeregfile_128x64                       3 x fakeregfile_128x64
setup slack WC, BC               530.7 ps, 1,209.3 ps                         536.3 ps, 1,211.9 ps
hold slack BC, WC                1.4 ps, 54.9 ps                              2.2 ps, 56.2 ps
failing endpoints                0                                            0
unconstrained endpoints          0                                            0
clock domain crossings           749 (40 sync, 180 handshake, 529 fifo)       375 (20 sync, 90 handshake, 265 fifo)
unexpected crossings             0                                            0
================================ ============================================ ============================================

In both builds the worst setup path runs from the APB address (``paddr[6]``
in the large build, ``paddr[7]`` in the small one) to
``u_regs/shadow_q[1456]``, the same path as in ``hfs_regs`` alone, and the
worst hold path is the reader-table write data of ``hfs_regs`` (in the small
build from ``u_regs/u_commit.lookup_state_q[5]`` to pin ``wd_in[14]`` of the
``u_acq_table`` macro). Every path between units therefore keeps at least
530.7 ps at WC in the large build and 536.3 ps in the small one. That
includes the port-to-port path of ``hfs_acq`` from ``sym_valid`` to
``corr_flush``, which the small unit run times at 287.1 ps behind the port
budgets, and the squarer path from ``corr_value``.

The large block was not timed again after the margin work on ``hfs_acq`` and
``hfs_trk``, because that needs every unit of the present tree synthesized
again, about three hours of synthesis on this machine.

Layout
------

``make pnr`` runs the stock flow (floorplan, placement, clock tree, routing
and the final report) on each unit of ``PNR_UNITS`` with the same
configuration and constraints, at 384 MHz for the core clock and 30.4 MHz for
the ADC side of ``hfs_fe``. ``dv/synth/pnr_sta.tcl`` then times the routed
unit with its extracted parasitics and propagated clocks at both corners,
reports the hold paths that end on a macro pin apart, counts signal nets
without a routed wire and reports the power at each corner, and
``dv/synth/pnr_summary.py`` collects these with the router's DRC count and
the final area and utilization into ``pnr_summary.txt``. The target fails on
negative slack at either corner, a DRC violation, an unrouted net or an
unconstrained endpoint.

The flow keeps its defaults except for the core utilization (40%), the
placement density (0.60), a macro halo of 2 um and the search distance of
detailed placement. The macro placer packs RAM tiles with only their halos
between them, and the 4 um channels that leaves hold no standard-cell row.
A buffer that the resizer drops inside a tile array must therefore move to
the edge of the array, which can be farther than the 27 um (500 sites, 100
rows) that detailed placement searches by default, so the configuration
raises the limit to 110 um in both directions.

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
hfs_pnr   279.2    1,051.3  60.5    24.9    0   0        36,769 4,288      41.7%       9.21  14.70
========= ======== ======== ======= ======= === ======== ====== ========== =========== ===== =====

It has no macros and no unconstrained endpoint, and every net is routed. The
first version of the timing script crashed openroad right after its first
report, where it queried the worst paths with ``find_timing_paths``, so the
script now reads the slack back from its own reports.

The first layout of ``hfs_sched`` (RTL of 600052e, ``make pnr-hfs_sched``)
ran before the wider search was set and stopped in detailed placement after
38 minutes. The floorplan held 32,059 standard cells and 124 macros
(61,774 um2) on a die 406.8 um square. After the resizer one of its 38,229
instances could not be placed: ``wire21668``, a BUFx16f that repair_design
inserted on a four-pin net, lay inside the tile
``u_bufs.u_out.g_macro.g_row[15].g_col[0].g_128x64.u_ram`` (a
fakeram7_128x64 at 312.9 um, 233.5 um). That tile belongs to a block of 68
tiles spanning 112 um by 329 um, and no free row lay within the default
search. We ran detailed placement alone on the same resized database with
the 110 um limit, but it had not finished after 16 minutes on the loaded
machine and was stopped, so the new limit is not yet shown to place that
buffer. The second attempt of ``hfs_sched`` is queued behind the units
below.

The queue then went on to ``hfs_pnr`` (RTL of 600052e, ``make
pnr-hfs_pnr``) with the wider search, one unit at a time with four threads.
Detailed routing left 9,844 violations after its first pass and none at the
end, and the routed unit is the second row of the table above. Its worst
setup path at WC runs from a write-lane register to the ``mem`` output port,
whose output delay takes most of the cycle. The queue was stopped after
``hfs_pnr``, because ``hfs_trk`` (RTL before its split) could not finish
before the end of the run, so ``hfs_trk``, ``hfs_eq`` and the second
attempt of ``hfs_sched`` were not laid out.

Sub-units
~~~~~~~~~

The units above about 40,000 cells do not fit the memory of this machine
(60,000 cells take 18 GB of its 24 GB), so they are to be laid out by their
sub-units, each synthesized as its own top from the same configuration. The
candidates are listed in ``SYNTH_PARTS``, and ``make synth-<part>`` and
``make pnr-<part>`` run them like a unit. The table gives, as a guide to the
split, the flops of each unit's first-level instances in its netlist of
89ef941. The combinational cells lose their hierarchy in technology mapping,
so they cannot be counted per instance, and a sub-unit's cell count has to
come from its own synthesis:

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
hfs_eq     61,441    3,401 flops: own logic 2,683, u_mer 479, u_recip 239
hfs_acq    49,829    6,117 flops: u_echo 1,661, u_lock 1,295, u_peak 1,105, u_metric 701,
                     u_ident 469, u_search 385, u_issue 287, own logic 214
========== ========= ======================================================================

The ``hfs_eq`` count is of 600052e and its flops are of 89ef941. Most of the
flops of ``hfs_eq`` sit in its own pipeline, so it has no split into
sub-units that would cover it, and it would need a larger machine. The
sub-units that would cover the others are their largest instances plus a
remainder of the unit with those instances as black boxes:

========== ===============================================================================
unit       sub-units to lay out
========== ===============================================================================
hfs_rsmp   ``hfs_rsmp_mf``, then the rest of ``hfs_rsmp``
hfs_chest  ``hfs_chest_lane`` (one per antenna, the same module), then the rest
hfs_corr   ``hfs_corr_lanes``, then the rest with the sample rings
hfs_regs   ``hfs_regs_commit``, ``hfs_regs_snap``, then the rest
hfs_fft    ``hfs_fft_kernel7``, ``hfs_fft_kernel5``, then the rest
hfs_acq    ``hfs_acq_echo``, ``hfs_acq_lock``, ``hfs_acq_peak``, then the rest
========== ===============================================================================

Three of the candidates were synthesized on bff8746 (large build, ``make
synth-hfs_corr_lanes``, ``make synth-hfs_rsmp_mf`` and ``make
synth-hfs_regs_commit``):

=================== ======= ========== ======== ======== ======= ======= ==============
sub-unit            cells   area (um2) setup WC setup BC hold BC hold WC RAMs in flops
=================== ======= ========== ======== ======== ======= ======= ==============
``hfs_corr_lanes``  138,530 16,505     728.1    1310.4   38.5    42.5    3 (8,000 bits)
``hfs_rsmp_mf``     90,132  11,805     684.8    1569.7   30.8    67.2    1 (64 bits)
``hfs_regs_commit`` 41,444  7,478      208.6    652.6    1.4     50.9    1 (4,096 bits)
=================== ======= ========== ======== ======== ======= ======= ==============

``hfs_regs_commit`` holds the six reader-table macros of ``hfs_regs`` (4 x
fakeram7_256x32, 2 x fakeregfile_128x64). Its worst setup path runs from its
input ``shadow[247]`` to its output ``rejected_pulse`` and only has the 40%
of a port-to-port path, which inside ``hfs_regs`` it does not face. Its
worst hold path is the flop of the commit walk driving the write data of the
``u_acq_table`` macro (1.4 ps). ``make synth-hfs_chest_lane`` stopped in
synthesis, because the flow's memory check rejects a 4,096-bit array of the
lane when the lane is the top. That was not looked into further.

The lane bank holds about three quarters of the cells of ``hfs_corr`` (its
178,680 cells are of 89ef941, and the unit has changed by five lines since),
and the matched filter more than half of ``hfs_rsmp``. They are between two
and four times the 40,000 cells that fit, so they must be split again, for
example by lane group or by tap group, before they can be laid out here. The
commit walk of ``hfs_regs`` is just above that size. The other candidates
were not synthesized, so their cell counts and whether each one fits are not
known. The remainder needs the unit synthesized with those instances as black
boxes, which ``syn/unit_blackboxes.tcl`` does so far only for the units of
``hfs_top``.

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
without reset that reaches the output before it is written. The testbench
prints the first unknown or differing cycle of each output as it happens.

The netlist must come from the same tree as the test. ``make gate`` takes it
from ``$(BUILD)/synth`` and synthesizes the unit first where it is missing, so
a netlist left from older RTL must be removed (or the unit synthesized again)
before the check. Every netlist here is of the large build, and the RTL named
is that of both the netlist and the test. Cycles counts the checked clock
edges:

========== ======= =================================== ====================== =========================
test       RTL     stimulus                            cycles                 result
========== ======= =================================== ====================== =========================
gate-fe    89ef941 ``fe_bittrue``, first 40 us         16,270                 pass
gate-sched b012a9a ``sched_own``, first 100 us         9,995                  pass
gate-eq    600052e ``eq_large``, first 60 us           17,731 of 29,995       stopped, no output
                                                                              unknown or different
gate-trk   none    ``corr_vectors_two``, first 200 us  none                   not run
gate-pnr   none    ``pnr_fh420``, first 60 us          none                   not run
gate-regs  none    ``regs_table_enables``, first 40 us none                   not run
========== ======= =================================== ====================== =========================

The check found flops without reset that reach an output in three units,
and each has been fixed. The read port of ``hfs_async_fifo`` showed the
unreset array on ``fifo_rdata`` for 287 cycles after reset, and ``gate-fe``
passes since the port reads zero while its valid is low (89ef941). The last
stage of the equalizer pipeline showed unknown bits on ``out_word`` in every
checked cycle of a first 25-cycle run. Since ``out_word`` reads zero without
its valid (e019d7c), no output of the equalizer was unknown or different in
the first 17,731 checked cycles of the full stretch. That run was stopped
there, because Icarus took about 80 minutes for those cycles on the loaded
machine, so ``make gate-eq`` itself has not passed. In ``hfs_sched`` the
output stage reached ``m_axis_tdata`` and ``m_axis_tuser`` while TVALID was
low, and the scratch macro's read data reached ``fft_scr_rdata`` before its
first read. Since fcddd10 the stream beat reads zero without TVALID and the
scratch word is passed only in the cycle that answers its read, and
``gate-sched`` passes on a netlist synthesized again from b012a9a.

What was not run
----------------

Only ``hfs_fe`` and ``hfs_pnr`` have been laid out to the end. The first
layout of ``hfs_sched`` stopped in detailed placement, and its second
attempt, with the wider search, was not run, and neither were ``hfs_trk``
and ``hfs_eq``. The hold
slack of 1.4 to 2.2 ps before placement in ``hfs_corr``, ``hfs_sched`` and
``hfs_regs`` has therefore not been seen after routing, and ``hfs_corr`` and
``hfs_regs`` are not in the queue at all. No sub-unit was laid out, only
three were synthesized, and no unit of the small build was laid out.

In the first table of the large build the rows of ``hfs_rsmp``,
``hfs_corr``, ``hfs_chest``, ``hfs_pnr``, ``hfs_fft`` and ``hfs_regs`` are
of 89ef941, and the large whole block was
not timed again after the margin work on ``hfs_acq`` and ``hfs_trk``. The
large build of ``hfs_acq`` was not synthesized on a019f57.

``gate-eq`` was stopped after 17,731 of its 29,995 cycles, ``gate-trk``,
``gate-pnr`` and ``gate-regs`` were not run, and no top-level test was run
on a netlist.
