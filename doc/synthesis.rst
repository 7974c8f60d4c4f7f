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

====================== ===================================================================
target                 what it does
====================== ===================================================================
``synth``              every unit, then the whole block, and the summary table
``synth-<unit>``       one unit, for example ``make synth-hfs_fft``
``synth-<part>``       one sub-unit of ``SYNTH_PARTS`` as its own top, for example
                       ``make synth-hfs_corr_lanes``
``synth-<unit>-rest``  the rest of a unit with its sub-units as black boxes, timed over
                       the sub-unit netlists, for example ``make synth-hfs_acq-rest``
``synth-hfs_top``      the top's own logic and the timing of the whole block
``sta-<name>``         the timing run alone, again, over a netlist already in the build
                       folder (after a change of the constraint file)
``synth-summary``      the summary of the runs already in the build folder
``pnr``                layout of every unit in ``PNR_UNITS``, then the layout table
``pnr-<unit>``         layout of one unit or sub-unit
``pnr-summary``        the layout table of the runs already in the build folder
``pnr-sta-<unit>``     timing of a routed unit again with the current constraint file
``pnr-grt-sta-<unit>`` timing of a unit whose detailed routing did not end, on its
                       global routes (estimates only)
``gate``               the gate-level reset check of every unit in the list below
``gate-<name>``        one of them (``fe``, ``trk``, ``eq``, ``sched``, ``pnr``, ``regs``,
                       ``rsmp``, ``corr``, ``fft``, ``acq``, ``chest``)
====================== ===================================================================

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
``timing.txt``                  the figures that the summary collects, with the worst
                                slack per capturing clock where both clocks are present
=============================== =========================================================

Constraints
-----------

The core clock runs at 384 MHz (2,604 ps) and the ADC clock at 30.4 MHz
(32,890 ps). A unit with only the core clock calls it ``clk``. In ``hfs_fe``
the port ``clk`` carries the ADC clock and ``core_clk`` the core clock, and
``hfs_top`` has ``clk_core`` and ``clk_adc``. In both the clocks are named
``clk_core`` and ``clk_adc``, and the constraint file tells the cases apart by
the ports it finds.

Every other port gets a minimum and a maximum delay. An ADC port is timed
against ``clk_adc`` at the port. A core port is timed against the core
clock as it arrives at the clock pin of one of the unit's own flops
(``-reference_pin``), which stands for a flop of the neighboring unit on
the same tree:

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

The neighbor's flops hang on the same core clock tree as ours, so its clock
edge reaches them when ours reaches our own flops. The constraint file
takes the first core flop of the netlist by name as the reference pin, and
the flow writes that pin by name into the constraints of every later stage.
Before placement the clock is ideal and carries no latency, so a port path
starts or ends at the clock edge and its slack is that of the budgets
above. After clock tree synthesis the reference pin is clocked at its
propagated insertion delay at each corner, like the flops behind the ports,
so the budgets hold at both corners whatever the length of the tree, and
only the skew of the tree is left between the two ends of a port path.

The core clock carries no latency. OpenSTA leaves the ideal latency of a
clock out of an input delay taken from a reference pin (only a source
latency is added), and a source latency would count against the crossing
bound below, which ignores only network latency. The timing run sorts the
crossings and reports the worst slack per clock over ``clk_core`` and
``clk_adc``. ``make sta-hfs_fe`` and ``make sta-hfs_acq_peak`` give the
same slacks as the earlier constraints with the virtual clock, and
``hfs_fe`` keeps its 135 crossings.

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
is the standard-cell and macro area. Every row was measured by ``make
synth-<unit>`` (with ``HFS_BUILD=small`` for the small build) and timed with
the constraint file described above. The RTL column names the commit whose RTL
was read. The runs were started at commits from 6a95aa8 to a04e233, and
``rtl/`` is the same in all of them. The ``hfs_rsmp``, ``hfs_corr`` and
``hfs_fft`` rows of the large build are of the RTL of a2afdad, which
resets the flops that the gate-level check found unknown (see Gate-level reset
check). Their small-build rows are still of 6a95aa8 and were not run again.
With the new resets ``hfs_corr`` counts 9 RAMs in flops (4,546 bits) against
12 (12,546 bits) before. The ``hfs_fe`` and ``hfs_fe_hold`` rows of the large
build are of the RTL of 5efb6ba, which adds the hold of the IQ loop over the
frame heads, and the small build's ``hfs_fe`` row is still that of 6a95aa8.
The ``hfs_trk`` rows of both builds are of c41a832, which holds an alias move
behind a waiting carrier update, and the large build's ``hfs_acq`` row is of
8f12e86, which fixes the MER count compare and the end of the long-echo scan
(the small build's row is still that of 6a95aa8).
No endpoint has negative slack or is left unconstrained in any row.

Every unit of the large build was synthesized again on the RTL of this release
(``make synth-<unit>``, RTL of e8c681f, whose ``rtl/`` is that of this
release). Slack is in ps before placement:

============= ======= ======== ======== ======= ======= ================ =================
unit          cells   setup WC setup BC hold BC hold WC RAMs in flops    ROMs in logic
============= ======= ======== ======== ======= ======= ================ =================
``hfs_fe``    17,492  1,364.4  1,604.3  30.8    67.2    1 (400 bits)     2 (640 bits)
``hfs_rsmp``  162,205 684.3    873.0    30.8    33.2    23 (6,128 bits)  none
``hfs_corr``  168,788 718.6    1,436.7  2.1     2.1     9 (4,546 bits)   none
``hfs_acq``   96,028  394.2    776.6    32.3    33.2    29 (3,642 bits)  none
``hfs_trk``   54,972  679.4    1,270.6  28.3    33.2    3 (2,560 bits)   none
``hfs_chest`` 400,851 465.2    963.9    13.3    33.2    4 (1,920 bits)   20 (37,376 bits)
``hfs_pnr``   35,165  823.9    1,345.5  30.8    34.7    none             none
``hfs_fft``   64,943  1,033.9  1,493.2  30.8    62.7    none             30 (24,320 bits)
``hfs_eq``    60,825  630.3    1,256.3  30.8    34.7    none             1 (960 bits)
``hfs_sched`` 30,067  1,041.7  1,334.8  2.1     2.1     1 (296 bits)     none
``hfs_regs``  74,145  476.2    1,189.6  1.4     44.6    3 (7,248 bits)   none
============= ======= ======== ======== ======= ======= ================ =================

The ``hfs_acq`` and ``hfs_regs`` rows are of the RTL of this release
(4e38019 and 13ae829, ``make synth-<unit>``), the ``hfs_chest`` row of
2b93f6c, the ``hfs_trk`` row of 8b168fa, which splits out its engine and
registers the loops' outputs (see Sub-units), and the others of e8c681f,
whose RTL of those units is unchanged. ``hfs_trk`` keeps 679.4 ps on the
path from ``cfg[10]`` into ``u_engine.apply_at[31]``, against 454.1 ps on
e8c681f.
``hfs_chest`` keeps 465.2 ps, on a rotation product of a far unit (from
``rotate_slot[1]`` into ``g_lane[0].u_far.pulse_re_im``). Earlier in this
release it missed by 184.4 ps on the path from ``slot_fitted[0]`` through
the choice between the fitted pulse and the average of a far lag and the
mux over the 52 far lags into the ``tap`` port, behind the 30% output
budget. The walk over the far taps (``u_walk``) now keeps the tap after the
current one and loads the value and position of the next far tap into
registers a cycle before it leaves, so the port sees the same depth
whatever the number of far lags, and the far taps leave in the same cycles
as before. That step alone kept 73.1 ps, because the ``antenna`` register
then selected the far values for two picks and its buffer chain of about 30
stages ran into the port. The port therefore selects its lane by its own
copy of the antenna, taken at the output start. A further OpenSTA query of
the same netlist gives 502.7 ps for the worst path into any port (a lane's
retained-tap count into ``cir_done``), 1,243.5 ps into ``tap`` and 833.0 ps
from ``antenna`` into the walk's tap registers. The hold slack at BC is
that of a bank select at the address pin of an average macro. ``hfs_acq``
keeps 394.2 ps, on the path from ``cfg[235]`` into ``u_lock.peak``, and
``hfs_regs`` 476.2 ps, from ``paddr[13]`` into the commit walk. The rows
below are of earlier RTL and keep their figures for comparison.

The large build:

=========== ======= ======= ========== ======== ======== ======= ======= ================ ========================================================================================
unit        RTL     cells   area (um2) setup WC setup BC hold BC hold WC RAMs in flops    macros
=========== ======= ======= ========== ======== ======== ======= ======= ================ ========================================================================================
hfs_fe      5efb6ba 17,492  2,268      1364.4   1604.3   30.8    67.2    1 (400 bits)     none
hfs_fe_hold 5efb6ba 1,006   149        1255.4   1554.8   37.4    33.2    none             none
hfs_rsmp    a2afdad 162,205 21,642     684.3    873.0    30.8    33.2    23 (6,128 bits)  none
hfs_corr    a2afdad 169,370 34,899     781.2    1434.8   2.1     2.1     9 (4,546 bits)   4 x fakeram7_2048x39
hfs_acq     8f12e86 69,878  9,580      449.0    809.5    32.2    33.2    15 (2,548 bits)  none
hfs_trk     c41a832 42,565  5,865      545.0    1307.2   28.3    33.2    3 (2,560 bits)   none
hfs_chest   6a95aa8 212,917 33,650     670.4    1027.4   13.3    33.2    4 (1,920 bits)   2 x fakeram7_2048x39
hfs_pnr     a2ef11b 35,165  4,126      823.9    1345.5   30.8    34.7    none             none
hfs_fft     a2afdad 64,943  9,222      1033.9   1493.2   30.8    62.7    none             none
hfs_eq      6a95aa8 60,825  7,712      630.3    1256.3   30.8    34.7    none             none
hfs_sched   6a95aa8 28,831  64,195     1065.2   1376.9   2.1     2.1     1 (296 bits)     6 x fakeram7_2048x39, 84 x fakeram7_256x32, 30 x fakeram7_128x64, 4 x fakeregfile_128x64
hfs_regs    6a95aa8 71,708  11,988     494.1    1195.9   2.1     44.6    3 (7,248 bits)   4 x fakeram7_256x32, 2 x fakeregfile_128x64
=========== ======= ======= ========== ======== ======== ======= ======= ================ ========================================================================================

The small build:

========= ======= ======= ========== ======== ======== ======= ======= =============== ========================================================================================
unit      RTL     cells   area (um2) setup WC setup BC hold BC hold WC RAMs in flops   macros
========= ======= ======= ========== ======== ======== ======= ======= =============== ========================================================================================
hfs_fe    6a95aa8 17,469  2,270      1364.4   1604.3   30.8    67.2    1 (400 bits)    none
hfs_rsmp  6a95aa8 87,091  11,628     766.4    933.7    30.8    33.2    14 (3,312 bits) none
hfs_corr  6a95aa8 101,198 19,199     914.3    1432.4   2.1     2.1     11 (6,945 bits) 2 x fakeram7_2048x39
hfs_acq   6a95aa8 55,295  7,578      461.4    800.7    32.2    33.2    15 (2,034 bits) none
hfs_trk   c41a832 42,386  5,837      471.2    1307.2   30.8    33.2    3 (2,560 bits)  none
hfs_chest 6a95aa8 100,434 15,992     775.0    1013.3   13.3    33.2    2 (960 bits)    1 x fakeram7_2048x39
hfs_pnr   a2ef11b 34,955  4,105      710.2    1295.9   30.8    34.7    none            none
hfs_fft   6a95aa8 64,217  9,138      968.5    1518.3   30.8    62.7    none            none
hfs_eq    6a95aa8 44,359  5,614      671.8    1270.3   30.8    34.7    none            none
hfs_sched 6a95aa8 23,425  41,645     1121.7   1374.4   2.1     2.1     1 (296 bits)    4 x fakeram7_2048x39, 42 x fakeram7_256x32, 30 x fakeram7_128x64, 1 x fakeregfile_128x64
hfs_regs  6a95aa8 66,177  11,053     461.3    1177.3   2.0     52.6    3 (5,744 bits)  4 x fakeram7_256x32, 2 x fakeregfile_128x64
========= ======= ======= ========== ======== ======== ======= ======= =============== ========================================================================================

The worst setup path at WC runs between these points (flop names without the
cell suffix):

========= ================================================ ========================== ================================================== ==========================
unit      startpoint, large                                endpoint, large            startpoint, small                                  endpoint, small
========= ================================================ ========================== ================================================== ==========================
hfs_fe    u_fifo.rbin[1]                                   fifo_rdata[24]             u_fifo.rbin[1]                                     fifo_rdata[24]
hfs_rsmp  fifo_rvalid[1]                                   fifo_rready[0]             u_mf.g_lane[2].g_antenna[0].g_part[1].product_q[1] u_mf.acc_q[226]
hfs_corr  u_lanes.lane_energy[85]                          u_lanes.lane_energy[125]   lane_energy[0]                                     u_lanes.shadow_energy[963]
hfs_acq   cfg[234]                                         u_lock.peak[549]           cfg[234]                                           u_lock.peak[517]
hfs_trk   peak_q[442]                                      dividend[35]               peak_q[439]                                        dividend[29]
hfs_chest g_lane[0].u_lane.u_select.u_topn.entry_valid[63] cir_done[8]                g_lane[0].u_lane.u_select.u_topn.entry_valid[31]   cir_done[6]
hfs_pnr   write_lane[0]                                    mem[37]                    block_row[4]                                       mem[0]
hfs_fft   u_kernel7.s17_3[31]                              u_kernel7.p8_4[35]         u_kernel7.s17_3[31]                                u_kernel7.p8_4[34]
hfs_eq    cfg[4]                                           u_mer.level_value[73]      cfg[4]                                             u_mer.level_value[74]
hfs_sched u_taps.u_taps.g_macro.rrow_q[0]                  tap_rd_data[0]             u_taps.u_taps macro, rdata_out[36]                 tap_rd_data[46]
hfs_regs  paddr[11]                                        u_commit.nonzero_q[506]    paddr[3]                                           shadow_q[409]
========= ================================================ ========================== ================================================== ==========================

Every row keeps the 300 ps that we keep before placement for wire load and
skew. The smallest margin is that of ``hfs_trk`` in the large build
(441.8 ps, 491.0 ps in the small one). Its path runs from ``peak_q`` through
the detector's power shift and the multiply by the detector gain into
``dividend``. Next come ``hfs_acq`` and ``hfs_regs``, with 461.3 to 494.1 ps in
the two builds. The path of ``hfs_acq`` runs from the configuration port
(``cfg[235]`` in the large build, behind the 30% input budget) into the peak
register of ``u_lock``. The same path kept 376.0 ps on 4e1eb9f, although the
only change of the unit since is the single-return form of the window start,
and we have not looked into where the difference comes from. ``hfs_regs`` is
limited by the APB address, from ``paddr`` into the commit state of
``u_commit`` in the large build and into the shadow registers in the small
one. The ``hfs_sched`` paths end at the port ``tap_rd_data``, so the output
budget takes 30% of them.

``hfs_chest`` did not synthesize between 7421cbf and ed70bee. The gain table
of the circular taps was one case statement of 512 entries, which yosys turns
into a ROM above the 4,096 bits that the flow's memory check allows, which
stopped the run. The table is now split into four case blocks of 128 entries,
and the check passes.

The small hold slacks end on a macro pin, against the macro's 50 ps hold
time, because a port or a flop drives the pin with no logic between. The
minimum input delay of a port is 2% of the cycle (52.1 ps), which leaves
2.1 ps behind a port (BC and WC alike, because the macro models carry one
corner):

========= ===== ==== ============================== ========================================================
unit      build hold startpoint                     endpoint
========= ===== ==== ============================== ========================================================
hfs_corr  large 2.1  port ``sym[0]``                ``g_ring[0].u_ring`` macro, pin ``wd_in[0]``
hfs_corr  small 2.1  port ``sym[0]``                ``g_ring[0].u_ring`` macro, pin ``wd_in[0]``
hfs_sched large 2.1  port ``tap[48]``               ``u_taps.u_taps`` macro, pin ``waddr_in[0]``
hfs_sched small 2.1  port ``tap[48]``               ``u_taps.u_taps`` macro, pin ``waddr_in[0]``
hfs_regs  large 2.1  ``u_commit.lookup_state_q[8]`` ``u_commit.u_acq_table`` macro, pin ``wd_in[17]``
hfs_regs  small 2.0  ``u_commit.lookup_state_q[8]`` ``u_commit.u_acq_table`` macro, pin ``wd_in[17]``
hfs_chest large 13.3 ``g_lane[1].u_lane.bank``      ``g_lane[1].u_lane.u_average`` macro, pin ``addr_in[9]``
hfs_chest small 13.3 ``g_lane[0].u_lane.bank``      ``g_lane[0].u_lane.u_average`` macro, pin ``addr_in[9]``
========= ===== ==== ============================== ========================================================

They are left to the hold repair of the layout. Every endpoint of a clock
domain crossing in ``hfs_fe`` (136 endpoints since 5efb6ba) falls into one of
the three kinds above: 21 synchronizer chains, 90 handshake registers and 25
FIFO read bits.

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

On the loaded machine of this round ``make synth-hfs_top`` took 8 minutes
51 seconds for the large build and 6 minutes 18 seconds for the small one,
with the unit netlists in place. The top's own synthesis takes a few seconds
of that, and the rest is the timing run. The units themselves took from about
1 to 21 minutes each (``hfs_chest`` the longest), and the large-build
``hfs_fft`` took 43 minutes on 4e1eb9f against 9 minutes for the small one
here.

On the RTL of this release the large build was timed again over the unit
netlists of the first table above (``make synth-hfs_top``, RTL of 4e38019).
It meets every check: 1,180,032 cells and 234,825 um2, setup 275.5 ps at WC
and 1,189.6 ps at BC, hold 1.4 ps at BC and 54.9 ps at WC at ``clk_core``,
2,439.7 ps and 30.8 ps at ``clk_adc``, no failing or unconstrained endpoint,
and 751 crossings, all of a known kind. Its worst core path runs between
units, from ``u_chest/antenna`` into ``u_regs/u_snap.taps_q[3][16]`` (the
CIR snapshot of a tap). That run took the ``hfs_chest`` netlist from before
the mend of its ``tap`` port path, whose misses in the unit alone ended at
that port behind the 30% output budget and kept more than 275.5 ps in the
block. The block was not timed again after the mend. The worst hold path is
the reader-table write data of ``hfs_regs`` as before.

The earlier large-build figures below are of the RTL of a2afdad (``make
synth-hfs_top``). The small build
was timed over its netlists of c41a832 (``make synth-hfs_top
HFS_BUILD=small``), whose ``hfs_rsmp``, ``hfs_corr``, ``hfs_acq`` and
``hfs_fft`` are still those of 6a95aa8, before the resets and the two
acquisition fixes of this release:

======================= ====================================== =====================================
figure                  large build                            small build
======================= ====================================== =====================================
cells                   954,503                                638,097
area                    207,573 um2                            134,212 um2
macros                  12 x fakeram7_2048x39,                 7 x fakeram7_2048x39,
                        88 x fakeram7_256x32,                  46 x fakeram7_256x32,
                        30 x fakeram7_128x64,                  30 x fakeram7_128x64,
                        6 x fakeregfile_128x64                 3 x fakeregfile_128x64
setup slack WC, BC      494.1 ps, 1,195.9 ps                   461.3 ps, 1,177.3 ps
hold slack BC, WC       2.1 ps, 55.9 ps                        2.0 ps, 55.8 ps
failing endpoints       0                                      0
unconstrained endpoints 0                                      0
clock domain crossings  751 (42 sync, 180 handshake, 529 fifo) 376 (21 sync, 90 handshake, 265 fifo)
unexpected crossings    0                                      0
======================= ====================================== =====================================

The worst slack per capturing clock, in ps (the summary lists it for any run
with both clocks):

===== ======== ======== ======== ======= =======
build clock    setup WC setup BC hold BC hold WC
===== ======== ======== ======== ======= =======
large clk_core 494.1    1195.9   2.1     55.9
large clk_adc  2439.7   2530.9   30.8    67.2
small clk_core 461.3    1177.3   2.0     55.8
small clk_adc  2439.7   2530.9   30.8    67.2
===== ======== ======== ======== ======= =======

The worst core path of both builds is the APB address path of ``hfs_regs``,
from ``paddr[11]`` into ``u_regs/u_commit.nonzero_q[506]`` in the large build
and from ``paddr[3]`` into ``u_regs/shadow_q[409]`` in the small one. Both
are the paths of the unit alone with the same slack, so every path between
units keeps at least 494.1 ps at WC in the large build and 461.3 ps in the
small one. The worst port path of ``hfs_acq`` alone (449.0 ps, from ``cfg``
into ``u_lock.peak``) keeps more in the block, where its input comes from a
register of ``hfs_regs`` rather than from the port budget. The hold of the
IQ loop adds one synchronizer per antenna to the crossings. The worst hold
path in both builds is the reader-table write data of ``hfs_regs``
(``u_regs/u_commit.lookup_state_q[8]`` into pin ``wd_in[17]`` of the
``u_acq_table`` macro), which is left to the hold repair of the layout. The
worst setup path captured by ``clk_adc`` is a gray-pointer bit of the
front-end FIFO entering its synchronizer
(``g_fe[0].u_fe/u_fifo.u_ptr_to_w.chain[4]``), which the crossing bound limits
to one core period. Every path inside the ADC domain therefore keeps at least
that much against its 32,890 ps period. The worst hold path at ``clk_adc`` is
a stage of the configuration handshake's synchronizer. Every crossing is one
of the three kinds under Constraints, and none is left over.

Sub-units
---------

A layout of about 60,000 cells takes 18 GB of the 24 GB of this machine, and
the other layouts and builds need the rest, so a unit above about 40,000 cells
is to be laid out by its sub-units. The candidates are listed in
``SYNTH_PARTS``. ``make synth-<part>`` synthesizes one of them as its own top
from the same configuration, and ``make pnr-<part>`` lays it out like a unit.

What is left of a unit is synthesized by ``make synth-<unit>-rest``. The unit
is elaborated whole, and ``syn/unit_blackboxes.tcl`` empties its sub-units
into black boxes, as it does with the units of ``hfs_top``. OpenSTA then links
the rest with the sub-unit netlists, so the paths between the rest and its
sub-units are timed through both. No logic is shared or removed across a
black-box boundary, so the linked design is larger than the unit synthesized
whole. A sub-unit netlist is built from the sub-unit's default parameters, and
the rest of ``hfs_chest`` is therefore linked correctly only in the large
build.

The table gives, as a guide to the split, the flops of each unit's first-level
instances in its netlist of the large build of the previous round (RTL of
88fa367, ``hfs_acq`` of dbd2549 and ``hfs_chest`` of ed70bee). The
combinational cells lose their hierarchy in technology mapping, so a
sub-unit's cell count has to come from its own synthesis:

========== ========= ======================================================================
unit       cells     flops of the first-level instances
========== ========= ======================================================================
hfs_corr   178,680   18,171: u_lanes 12,373, g_ring[0].u_delay 2,080,
                     g_ring[1].u_delay 2,080, own logic 1,620, u_gen_a 9, u_gen_b 9
hfs_rsmp   161,201   17,394: u_mf 10,373, u_farrow 1,873, u_aa 1,360, own logic
                     1,166, g_derotate[1].u_cordic 1,070, g_derotate[0].u_cordic 835, u_nco
                     717
hfs_chest  212,861   14,614: g_lane[0].u_lane 6,536, g_lane[1].u_lane 6,529,
                     g_lane[1].u_far 439, g_lane[0].u_far 436, own logic 355, u_drift 319
hfs_regs   70,250    12,797: u_commit 6,317, own logic 3,445, u_snap 3,035
hfs_acq    69,466    7,829: u_echo 1,723, u_lock 1,331, u_metric 1,276, u_alias 1,067,
                     u_peak 1,009, u_ident 470, u_search 387, u_issue 345, own logic 221
hfs_fft    64,217    7,603: u_kernel7 3,066, u_kernel5 1,651, own logic 918,
                     u_twiddle 766, u_kernel3 549, u_kernel4 250, u_cmul 210, u_scale 114,
                     u_bound 79
hfs_eq     61,441    3,401: own logic 1,559, g_antenna[0] 562, g_antenna[1] 562,
                     u_mer 479, u_recip 239
========== ========= ======================================================================

Most of the flops of ``hfs_eq`` sit in its own pipeline and in the two antenna
branches, which are the same module, so it has no split that brings it well
below 40,000 cells. It needs a machine with more memory. The others would be
covered by their largest instances plus a remainder of the unit with those
instances as black boxes:

========== ===============================================================================
unit       sub-units to lay out
========== ===============================================================================
hfs_corr   ``hfs_corr_lanes``, then the rest with the sample rings
hfs_rsmp   ``hfs_rsmp_mf``, then the rest of ``hfs_rsmp``
hfs_chest  ``hfs_chest_lane`` (one per antenna, the same module), then the rest
hfs_regs   ``hfs_regs_commit``, ``hfs_regs_snap``, then the rest
hfs_acq    ``hfs_acq_echo``, ``hfs_acq_lock``, ``hfs_acq_peak``, then the rest
hfs_fft    ``hfs_fft_kernel7``, ``hfs_fft_kernel5``, then the rest
hfs_trk    ``hfs_trk_timing``, ``hfs_trk_carrier``, ``hfs_trk_intake``, ``hfs_trk_engine``
========== ===============================================================================

The sub-units of the large build were synthesized by ``make synth-<part>`` on
4e1eb9f, whose RTL of each of them is that of 6a95aa8. In this round they were
timed again by ``make sta-<part>`` with the present constraint file, which
gave the same figures. The ``hfs_regs_commit`` row is of 13ae829, which
latches the shadow head mode in the commit sequencer (``make
synth-hfs_regs_commit``). The rows of bff8746 are of the previous round and of
the earlier constraint file. ``hfs_corr_lanes`` has changed since (f798ea9),
and of ``hfs_rsmp_mf`` only the shared package has. The ``hfs_acq_echo`` row
of 73562f8 is of the scan that pairs lags across rank and chunk borders
(``make synth-hfs_acq_echo``). Its lead lags and border flags add 361 cells
to the 18,328 that the RTL of 5af0ced gives on the same flow. The rows of
e8c681f are of the RTL of this release, and the tracking rows are of
8b168fa, which splits the engine out of ``hfs_trk`` (below):

=================== ======= ======= ========== ======== ======== ======= ======= ==============
sub-unit            RTL     cells   area (um2) setup WC setup BC hold BC hold WC RAMs in flops
=================== ======= ======= ========== ======== ======== ======= ======= ==============
``hfs_acq_echo``    4e1eb9f 16,918  2,244      960.1    1002.3   32.6    33.2    4 (858 bits)
``hfs_acq_lock``    4e1eb9f 14,671  1,815      619.8    907.2    37.3    33.2    none
``hfs_acq_peak``    4e1eb9f 4,829   710        1298.9   1575.4   36.9    42.5    none
``hfs_fft_kernel7`` 4e1eb9f 28,434  4,076      907.9    1390.2   30.8    33.2    none
``hfs_fft_kernel5`` 4e1eb9f 14,160  2,081      906.1    1386.8   30.8    33.2    none
``hfs_regs_snap``   4e1eb9f 16,236  2,265      644.4    849.5    37.0    42.8    1 (3,008 bits)
``hfs_regs_commit`` 13ae829 41,405  7,468      312.0    698.2    1.4     52.6    1 (4,096 bits)
``hfs_corr_lanes``  bff8746 138,530 16,505     728.1    1310.4   38.5    42.5    3 (8,000 bits)
``hfs_rsmp_mf``     bff8746 90,132  11,805     684.8    1569.7   30.8    67.2    1 (64 bits)
``hfs_chest_lane``  4e1eb9f 94,448  15,282     819.3    1445.4   20.2    34.7    2 (960 bits)
``hfs_acq_lock``    e8c681f 15,207  1,940      681.5    905.6    37.3    33.2    none
``hfs_trk_timing``  8b168fa 22,301  2,748      502.3    1198.2   38.2    33.2    none
``hfs_trk_carrier`` 8b168fa 8,068   1,038      350.4    1123.5   36.2    59.9    none
``hfs_trk_intake``  8b168fa 3,261   567        907.8    974.7    38.5    58.7    none
``hfs_trk_engine``  8b168fa 26,007  3,637      380.1    1145.6   30.8    60.8    3 (2,560 bits)
``hfs_acq_echo``    73562f8 18,689  2,482      960.1    1002.3   32.6    33.2    4 (858 bits)
=================== ======= ======= ========== ======== ======== ======= ======= ==============

Every sub-unit of ``hfs_acq`` and ``hfs_fft``, and ``hfs_regs_snap``, is below
30,000 cells and fits this machine. Several of their worst paths run from an
input port, or between two ports (``hfs_acq_echo`` from ``rsp[164]`` to
``rsp_taken``), and so get only 70% or 40% of the cycle here, which inside the
unit they do not face. ``hfs_regs_commit`` holds the six reader-table macros
of ``hfs_regs``. Its worst setup path runs from its input ``shadow[234]`` to
its output ``rejected_pulse`` and is such a port-to-port path. The commit
sequencer latches the head period and the entry count when it checks the
shadow set, so the slip-map and reader-table writes that follow no longer
start at the ``shadow`` port.

The tracking sub-units are the three loop modules of ``hfs_trk`` and its
engine (``hfs_trk_engine``), which holds the engine state, the CORDIC and the
divider. ``hfs_trk`` itself only connects them. On e8c681f the engine still
sat in ``hfs_trk``, and two loop modules failed at WC as tops on paths that
ran straight from an input to an output and so got 40% of the cycle
(1,041.6 ps). In ``hfs_trk_timing`` these were 26 bits of ``ted_dividend``
(worst -659.0 ps from ``peak_q[449]`` to ``ted_dividend[34]``), and in
``hfs_trk_carrier`` the single output ``fine_ok`` (-120.1 ps from
``work[1]``). Inside ``hfs_trk`` both ends were engine flops.

We removed these paths in the RTL and left the port budgets alone. The timing
loop now registers the detector's power shift when the engine enters its
timing steps, and the divisor and the zero test one step later. The magnitude
of the shifted error and its product with the detector gain take two new
engine steps (``ENG_TIMING_MAGNITUDE`` and ``ENG_TIMING_DIVIDEND``) ahead of
the divider setup. ``timing_run`` is decided in the freshness test. The
carrier loop registers the pair distance in the first freshness step, its
range test in the second and ``fine_ok`` in the third, which is where the
engine already waited for them, so only the timing error costs the engine two
cycles. The timing loop also keeps its own antenna count and registers the
next antenna's operands while the engine sums the previous one. Before that
change its layout kept only 51.9 ps after the floorplan, on the path from the
engine's ``antenna`` through the operand multiplexer into
``timing_part_im[32]``. The engine keeps the values of the kept peak and the
alias sums, which only it reads, so no adder output of the engine leaves it
either. The tracking tests, ``make test-top_bittrue`` and ``make
test-top_bittrue_skips`` pass on 8b168fa with every update unchanged.

We timed each netlist of 8b168fa by path kind at WC in an OpenSTA run of our
own, which no make target repeats. It found no path from an input to an
output of ``hfs_trk_timing``, ``hfs_trk_carrier`` or ``hfs_trk_engine``,
while the same run lists ``engine_idle`` to ``take_coarse`` of
``hfs_trk_intake`` (907.8 ps). The other kinds keep at least this much:

=================== ============== ============== ============
sub-unit            input to flop  flop to output flop to flop
=================== ============== ============== ============
``hfs_trk_timing``  502.3          981.1          1,137.6
``hfs_trk_carrier`` 350.4          1,362.2        1,011.0
``hfs_trk_engine``  684.8          380.1          963.0
=================== ============== ============== ============

The worst path of the carrier loop runs from the input ``quotient[3]``
through the alias multiple into ``carrier_word[31]``, and that of the engine
from ``latest[0]`` through the deadline test to the output ``in_time``.

The remainders of the large build were synthesized by ``make
synth-<unit>-rest`` on 4e1eb9f and timed again in this round by ``make
sta-<unit>-rest``, with the same figures. The RTL of ``hfs_fft`` and
``hfs_regs`` has not changed since, and that of ``hfs_acq`` has in its window
start (6505c7c). Own cells count the remainder's netlist, linked cells the
remainder with its sub-unit netlists, and the unit whole is the row of the
unit in the large-build table above. The slacks are those of the linked
design:

================= ======= ========= ============ ========== ======== ======== ======= =======
remainder         RTL     own cells linked cells unit whole setup WC setup BC hold BC hold WC
================= ======= ========= ============ ========== ======== ======== ======= =======
``hfs_acq-rest``  4e1eb9f 42,982    79,397       69,485     560.8    843.0    32.3    33.2
``hfs_fft-rest``  4e1eb9f 24,201    66,793       64,217     1152.6   1510.7   30.8    62.7
``hfs_regs-rest`` 4e1eb9f 18,366    76,044       71,708     260.7    1065.1   1.4     44.6
``hfs_trk-rest``  8b168fa 7         59,640       54,972     711.7    1284.1   30.8    33.2
================= ======= ========= ============ ========== ======== ======== ======= =======

``hfs_acq`` is thus covered by four layouts of 4,829, 14,671, 16,918 and
42,982 cells, and the last is just above the 40,000 that fit. Its worst path
runs from ``u_search.search_windows`` to the output ``corr_flush``.
``hfs_fft`` is covered by three layouts of 28,434, 14,160 and 24,201 cells.
Linked, its worst path lies inside the 7-point kernel (``u_kernel7/s16_3`` to
``u_kernel7/p7_4``), which keeps 1152.6 ps there against 968.5 ps in the unit
synthesized whole, because each run maps the kernel on its own.

``hfs_regs`` is covered by 41,444, 16,236 and 18,366 cells, but the split
costs it margin. Linked, its worst path runs from ``paddr[11]`` into
``u_commit``, back out to the rest and into ``u_commit`` again before it ends
at ``u_commit/nonzero_q[383]``. It keeps only 260.7 ps at WC, below the 300 ps
we keep before placement, while the unit synthesized whole keeps 494.1 ps on
the same kind of path (``paddr[11]`` into ``u_commit.nonzero_q[506]``). Synthesized apart, the logic on the two sides of
the boundary cannot be merged. A layout of ``hfs_regs`` by sub-units therefore
needs that path looked at first, for example with a register at the boundary,
and the RTL was not changed for it. The worst hold path is the commit walk
driving the write data of the ``u_acq_table`` macro (1.4 ps), as in
``hfs_regs_commit`` alone.

The ``hfs_trk-rest`` row is of 8b168fa (``make synth-hfs_trk-rest``), where
the rest of ``hfs_trk`` is only the top that connects the four sub-units, and
the unit whole is its own run on the same RTL (``make synth-hfs_trk``).
``hfs_trk`` is thus covered by 22,301, 8,068, 3,261 and 26,007 cells, every
part below 40,000. Linked, it keeps 711.7 ps at WC, and the unit synthesized
whole 679.4 ps, both from ``cfg[10]`` into the engine's ``apply_at``. All four
sub-units are laid out on their own (see Layout), so no remainder of
``hfs_trk`` needs a layout.

A layout of a remainder needs the flow to take its sub-units as black boxes
without a layout view, which has not been tried.

The lane bank and the matched filter contain no module below them that could
be synthesized on its own. ``hfs_corr_lanes`` builds its 24 lanes in one
generate loop (``g_lane``) of the module itself. Lane k takes its chip from a
shared shift register (``chip_history``) k steps late, and the shadow sums of
all lanes leave through one multiplexer indexed by ``emit_index``.
``hfs_rsmp_mf`` is also a single module. Its three lanes per antenna and
component (``g_lane``) read the same 129-sample history (``history_q``) at
indices that move with ``fold_cycle_q``, and the lane sums meet in ``g_out``.
A split by lane group or tap group therefore needs a new module in the RTL,
and the RTL was left as it is.

The split that would cover them is this. The 24 correlator lanes are alike, so
four groups of six lanes, each with its own slice of the shadow set, would
come to roughly a quarter of the 138,530 cells each, with the chip history and
a four-way beat select left in the rest of ``hfs_corr``. The matched filter
splits by antenna into two halves of roughly 45,000 cells, which is still too
large. Its lanes split further, because lane ``l`` only reads the history
between ``22 l`` and ``22 l + 21`` from either end, so three lane modules with
the history and the final sums in the rest would each hold one lane's
multipliers and read multiplexers for both antennas. These sizes are estimates
from the structure and were not synthesized.

``make synth-hfs_chest_lane`` stopped at the flow's memory check when it was
tried on a5e3a44. The check names its own limit in its error message
("Synthesized memory size 4096 exceeds SYNTH_MEMORY_MAX_BITS"), which had been
read as the size of an array of the lane. The array was the gain table of the
circular taps, used by the lane's ``u_emit`` and ``u_resid``, which elaborates
into two ROMs of 512 by 16 bits. This is the same table that stopped
``hfs_chest`` until ed70bee split it into four case blocks. An elaboration of
the lane as top with the flow's front end and defines (read_slang, proc and
memory_collect) on 4e1eb9f finds eight ROMs of 2,048 bits and two arrays of
480 bits, all within the check, so the flow setup needs no change for the
lane. ``make synth-hfs_chest_lane`` then ran through on 4e1eb9f (row above).
The lane keeps one fakeram7_2048x39 for its CIR banks, and the gain tables end
as six ROMs of 10,496 bits in all, none above the limit. At 94,448 cells the
lane is itself more than twice what fits, and the two lanes make up most of
``hfs_chest``, so the channel estimate needs a split below the lane before it
can be laid out here.

Layout
------

``make pnr`` runs the stock flow (floorplan, placement, clock tree, routing
and the final report) on each unit of ``PNR_UNITS`` with the same
configuration and constraints, at 384 MHz for the core clock and 30.4 MHz for
the ADC side of ``hfs_fe``. ``make pnr-<part>`` does the same for a sub-unit
of ``SYNTH_PARTS``. ``dv/synth/pnr_sta.tcl`` then times the routed unit with
its extracted parasitics and propagated clocks at both corners, reports the
insertion delay of each clock tree, counts signal nets without a routed wire
and reports the power at each corner. It also reports one hold path for every
macro input pin that has one (``hold_macro_wc.rpt`` and ``_bc``), apart from
the general hold list. ``dv/synth/pnr_summary.py`` collects these with the
router's DRC count and the final area and utilization into
``pnr_summary.txt``, where the macro pins are grouped by macro and pin bus,
each group with its pin count and its worst path. ``make pnr`` and ``make
pnr-<unit>`` fail on negative slack at either corner, a DRC violation, an
unrouted net or an unconstrained endpoint. The timing script reads the slack
back from its own reports, because ``find_timing_paths`` crashes openroad on
a routed design with parasitics.

``make pnr-sta-<unit>`` runs the same timing step again on a unit that is
already routed, with a copy of the current constraint file in place of the
one the flow wrote, and prints the summary of that unit. It is meant for a
constraint change, and it leaves the layout as it is.

``make pnr-grt-sta-<unit>`` times a unit whose detailed routing did not end.
The flow keeps only the guides of the global routes, which give no
parasitics, so the step routes the saved design (``5_1_grt.odb``) globally
again with the flow's settings and times it with the parasitics estimated
from those routes. Its reports and ``grt_summary.txt`` land in the unit's
``grt`` folder, and the target fails on negative slack only. Its figures
are estimates and no layout result.

The flow keeps its defaults except for the core utilization (40%), the
placement density (0.60), the macro halo and the search distance of detailed
placement. The macro placer packs RAM tiles with only their halos between
them. With the default halo of 2 um the channels are 4 um wide, and since the
rows are cut 2 um from every macro, they hold no standard-cell row. A buffer
that the resizer drops inside a tile array must then move to the edge of the
array, which can be farther than the 27 um (500 sites, 100 rows) that
detailed placement searches by default, so the configuration raises the
limit to 110 um in both directions. ``hfs_sched`` has 124 tiles, and for it
the halo is 3 um and the rows are cut 1 um from a macro. Its channels are
then 6 um wide with a 4 um band of rows. A 4 um halo would have given the
tiles and their halos three quarters of the die at 40% utilization.

Port timing after the clock tree
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Once the clock tree is built, every flop is clocked at its own insertion
delay, and so is the reference pin that the core ports are timed from (see
Constraints). A port path thus sees the tree at both of its ends, at either
corner, and only the skew of the tree is left between them. Take the output
``coarse_result[40]`` of the routed ``hfs_trk``, which its own flop drives
with no logic between. At BC the reference pin is clocked at 133.9 ps, so
the neighbor captures there, and the output flop launches at about the same
time from the same tree. Timed again by ``make pnr-sta-hfs_trk``, its hold
slack is 73.3 ps. Against the earlier virtual clock, whose fixed 250 ps could
not follow a tree of 124 to 153 ps, the same path failed by 42.9 ps.

The trees of the routed units, as ``pnr_summary.txt`` lists them (insertion
delay at the register and macro clock pins, shortest to longest):

=================== ======= ============== ==============
unit                RTL     WC (ps)        BC (ps)
=================== ======= ============== ==============
``hfs_trk``         2c66ec1 207.2 to 243.0 123.9 to 152.7
``hfs_acq_lock``    6a95aa8 147.1 to 187.0 82.6 to 106.3
``hfs_acq_lock``    e8c681f 155.0 to 183.2 87.5 to 105.6
``hfs_trk_timing``  e8c681f 125.6 to 157.4 71.8 to 94.2
``hfs_trk_carrier`` e8c681f 117.0 to 142.9 64.5 to 80.9
``hfs_trk_timing``  8b168fa 152.2 to 179.8 87.3 to 104.2
``hfs_trk_carrier`` 8b168fa 110.5 to 135.6 61.4 to 76.4
``hfs_trk_engine``  8b168fa 177.0 to 214.9 104.2 to 132.6
``hfs_trk_intake``  e8c681f 131.7 to 151.9 66.5 to 78.5
``hfs_acq_echo``    6a95aa8 150.7 to 185.4 84.2 to 105.5
``hfs_acq_echo``    5af0ced 154.3 to 192.2 86.8 to 111.5
``hfs_acq_echo``    73562f8 153.4 to 185.9 86.5 to 105.3
``hfs_sched_taps``  6a95aa8 99.2 to 141.7  56.3 to 81.2
``hfs_sched_taps``  d380bea 139.9 to 177.9 79.1 to 109.1
``hfs_regs_snap``   6a95aa8 157.1 to 182.0 87.3 to 105.8
``hfs_fft_kernel5`` 6a95aa8 152.6 to 191.4 82.8 to 111.9
``hfs_fft_kernel7`` 6a95aa8 172.0 to 208.8 101.1 to 131.0
=================== ======= ============== ==============

The ASAP7 fast corner runs a tree at about 0.6 of its slow delay, and a
small sub-unit has a short tree, which is why no single latency figure
could serve every unit at both corners. With the reference pin the hold
repair of ``hfs_acq_lock`` and ``hfs_acq_echo`` found no violation after the
clock tree or after global routing, where the first attempt at
``hfs_acq_lock``, against the virtual clock, had needed 2,508 and 651 hold
buffers.

Results
~~~~~~~

Slack is in ps and power in mW. Every row was measured by ``make
pnr-<unit>`` (the sub-units by ``make pnr-<part>``), except ``hfs_trk``,
whose routed layout was timed again by ``make pnr-sta-hfs_trk`` under the
current constraints, and ``hfs_trk_engine``, whose detailed routing was
resumed as described below. Cell area leaves out the macros:

=================== ======= ======== ======== ======= ======= === ======== ====== ========== =========== ===== =====
unit                RTL     setup WC setup BC hold WC hold BC DRC unrouted cells  cell area  utilization power power
                                                                                  (um2)                  WC    BC
=================== ======= ======== ======== ======= ======= === ======== ====== ========== =========== ===== =====
``hfs_fe``          c2dc4a7 1,072.4  1,464.0  29.2    23.1    0   0        19,139 2,360      41.9%       1.28  2.10
``hfs_pnr``         600052e 279.2    1,051.3  60.5    24.9    0   0        36,769 4,288      41.7%       9.21  14.70
``hfs_trk``         2c66ec1 70.0     1,250.1  57.4    22.6    0   0        45,982 6,028      42.5%       18.50 30.90
``hfs_acq_lock``    6a95aa8 345.8    809.2    45.0    37.4    0   0        18,275 2,050      45.3%       2.85  4.60
``hfs_acq_lock``    e8c681f 374.2    839.6    38.2    37.4    0   0        18,921 2,184      45.2%       3.38  5.47
``hfs_trk_timing``  e8c681f -661.9   250.4    40.3    37.1    0   0        24,916 2,863      42.7%       16.50 27.80
``hfs_trk_carrier`` e8c681f -101.1   502.8    46.0    36.1    0   0        10,756 1,255      44.3%       4.24  7.07
``hfs_trk_intake``  e8c681f 791.3    927.6    50.2    46.5    0   0        5,642  718        50.9%       1.16  1.85
``hfs_trk_timing``  8b168fa 439.5    1,180.8  33.4    37.3    0   0        24,361 2,856      41.7%       20.30 34.30
``hfs_trk_carrier`` 8b168fa 164.7    1,075.5  56.5    36.5    0   0        9,458  1,115      43.2%       4.37  7.28
``hfs_trk_engine``  8b168fa 232.4    1,097.4  53.4    25.1    0   0        29,810 3,906      43.1%       39.20 65.70
``hfs_acq_echo``    6a95aa8 900.1    977.1    39.1    21.4    0   0        17,605 2,296      41.0%       5.95  9.87
``hfs_acq_echo``    5af0ced 892.2    974.0    27.0    18.7    0   0        19,178 2,506      41.1%       6.38  10.50
``hfs_acq_echo``    73562f8 903.8    978.6    37.1    28.2    0   0        19,469 2,535      41.0%       6.57  10.90
``hfs_sched_taps``  6a95aa8 449.4    772.8    40.6    15.7    0   0        3,761  361.5      42.7%       9.25  9.52
``hfs_sched_taps``  d380bea 531.3    806.9    28.1    1.2     0   0        3,939  394.5      42.9%       9.31  9.61
``hfs_regs_snap``   6a95aa8 142.0    590.0    48.1    37.5    0   0        16,587 2,319      41.1%       2.29  3.61
``hfs_fft_kernel5`` 6a95aa8 817.0    1,355.2  16.0    17.7    0   0        14,973 2,155      41.6%       18.10 30.20
``hfs_fft_kernel7`` 6a95aa8 831.0    1,373.4  26.2    22.6    0   0        29,597 4,183      41.2%       50.70 85.00
``hfs_regs_commit`` 13ae829 56.7     564.1    32.4    37.0    0   0        44,281 5,803      41.4%       14.00 16.90
=================== ======= ======== ======== ======= ======= === ======== ====== ========== =========== ===== =====

No unit has an unconstrained endpoint. ``hfs_sched_taps`` and
``hfs_regs_commit`` are the routed units with macros, and their macro pins are
described under Hold at macro pins.

The worst setup path of ``hfs_regs_commit`` runs from the input
``shadow[247]`` to the output ``rejected_pulse`` at both corners. It is a
port-to-port path with 40% of the cycle, which it does not face inside
``hfs_regs``. Its worst hold paths are the removal check from ``rst_n`` into
``high_q[150]`` (WC) and the loop of the flop ``pnr_stale_q`` (BC).

The ``hfs_fe`` and ``hfs_pnr`` rows are older layouts, of older RTL (c2dc4a7
and 600052e) and of the first constraints, which timed every core port
against the core clock at the port. The ``hfs_fe`` floorplan inserted 1,059
TIEHI cells, one for the set pin of each of the 1,057 flops with an
asynchronous reset, because ASAP7 has only a set-and-reset flop, and
detailed routing took five passes (3,211 violations after the first). The
``hfs_pnr`` router left 9,844 violations after its first pass and none at
the end. Its worst setup path at WC runs from a write-lane register to the
``mem`` output port, whose output delay takes 30% of the cycle.

The ``hfs_trk`` row is the second layout of the unit (RTL of 2c66ec1, ``make
pnr-hfs_trk``), which was built under the virtual clock. Its floorplan held
41,102 instances on a die of 121.3 um square with 1,267 pins, and added
2,706 TIEHI cells. Placement took 19 minutes and the clock tree 2 minutes on
the loaded machine. Global routing took 21 minutes and left no overflow.
Detailed routing left 8,945 violations after its first pass and was stopped
in the second, then resumed from the global route on the quiet machine with
eight threads, where it reached no violation in about 20 minutes. Timed by
``make pnr-hfs_trk`` itself, against the virtual clock, 280 endpoints failed
hold at BC (worst -42.9 ps, from the flop of ``coarse_result[40]`` to its
output port) and setup at BC was 1,142.8 ps. Timed again with the reference
pin, every check is met. The worst hold path at BC is now a register pair
inside the CORDIC (``u_cordic.valid_pipe[14]`` to ``[15]``), and setup at BC
rises because its worst path starts at the input ``cfg[10]``, which the
virtual clock launched at 250 ps and the reference pin launches at about
134 ps. The netlist still holds the 489 hold buffers that the flow inserted
against the virtual clock, and the unit has not been laid out again under
the current constraints.

``hfs_acq_lock`` (RTL of 6a95aa8, ``make pnr-hfs_acq_lock``) is its second
attempt and the first under the reference pin. Its floorplan held 14,671
instances on a die of 69.4 um square with 2,501 pins, and added 1,246 TIEHI
cells. The hold repair found nothing to fix after the clock tree or after
global routing, which left no overflow. Detailed routing went from 4,188
violations after its first pass to none after the fifth, and took 33 of the
46 minutes of the run on the loaded machine. Its worst setup path at WC runs
from the input ``ref_power[7]`` into ``switch_greater``, and a path from an
input has only 70% of the cycle here. The worst hold path at BC is
a flop that holds its own value (``lock_frame[10]``).

``hfs_acq_lock`` was laid out again on the RTL of e8c681f (``make
pnr-hfs_acq_lock``), which adds the alias exit on sure heads and the timing
fields of the reports. The netlist grows from 14,671 to 15,207 instances, and
``make synth-hfs_acq_lock`` gives it 681.5 ps of setup at WC before placement.
The floorplan put it on a die of 71.6 um square with 2,527 pins and added
1,263 TIEHI and 6 TIELO cells. Again the hold repair found nothing to fix
after the clock tree or after global routing, which left no overflow.
Detailed routing went from 4,506 violations after its first pass to none
after the fifth and took 20 of the 28 minutes of the run. The worst setup
path at WC is still the one from ``ref_power`` (bit 10 now) into
``switch_greater``, and it keeps 374.2 ps against 345.8 ps before. The worst
hold path at BC is again a flop that holds its own value (``peak[548]``), and
the worst at WC is the removal check of ``rst_n`` at ``frame_event[6]``.

The first layouts of ``hfs_trk_timing`` and ``hfs_trk_carrier`` (RTL of
e8c681f) were routed with no DRC violation and met hold at both corners, but
failed setup at WC on their input-to-output paths under the port budgets, by
661.9 ps at 29 bits of ``ted_dividend`` and by 101.1 ps at ``fine_ok``. These
paths are gone on 8b168fa (see Sub-units), and both modules were laid out
again on it together with ``hfs_trk_engine``. The rows of e8c681f stay in the
tables above for comparison.

``hfs_trk_timing`` (RTL of 8b168fa, ``make pnr-hfs_trk_timing``) held 22,301
instances in a core of 6,844 um2 with 1,050 pins, and the floorplan added
1,048 TIEHI and 22 TIELO cells. Neither repair found a setup or hold
violation after the clock tree or after global routing, which left no
overflow. Detailed routing went from 3,627 violations after its first pass
to none after the sixth and took 27 of the 56 minutes of the run on the
loaded machine. Every check is met. The worst setup path at WC runs from the
input ``peak_q[550]`` into ``pair_span[31]`` (439.5 ps), the worst hold path at
BC is a flop that holds its own value (``ted_magnitude[26]``), and the worst
at WC runs from ``tnco_nominal[20]`` into ``nominal_q[20]``. An earlier start
on de46bc5 was stopped after the floorplan, where the operand path of the
products kept 51.9 ps, and 8b168fa registers those operands.

``hfs_trk_carrier`` (RTL of 8b168fa, ``make pnr-hfs_trk_carrier``) held 8,068
instances with 1,106 pins, and the floorplan added 625 TIEHI cells. Again no
repair found a violation, and global routing left no overflow. Detailed
routing went from 1,938 violations after its first pass to none after the
fourth, and the run took 11 minutes. Every check is met. The worst setup path
at WC runs from the input ``quotient[1]`` through the alias multiple into
``carrier_word[31]`` (164.7 ps). The worst hold path at BC is again
``drift_active`` holding its value, and the worst at WC is the removal check
of ``rst_n`` at ``fine_num[11]``.

``hfs_trk_engine`` (RTL of 8b168fa, ``make pnr-hfs_trk_engine``) is the first
layout of the engine, the CORDIC and the divider. Its floorplan held 26,007
instances with 2,034 pins and added 1,354 TIEHI and 2 TIELO cells. No repair
found a violation, and global routing left no overflow. The first detailed
routing was killed at 20% of its first pass, when the jobs on the machine
used up its memory (the router held 6.5 GB). It was resumed from the saved
global route with the flow's own steps and then timed and summarized with
the commands of ``make pnr-hfs_trk_engine``. The resumed router went from
5,899 violations after its first pass to none after the fifth in 24 minutes
and held up to 9.3 GB. Every check is met. The worst setup path at WC runs
from ``latest[0]`` through the deadline test to the output ``in_time``
(232.4 ps), the worst hold path at BC is a register pair inside the CORDIC
(``u_cordic.z[13][1]`` to ``z[14][1]``), and the worst at WC runs from the
input ``held_coarse[19]`` into ``coarse_q[19]``.

``hfs_trk_intake`` (RTL of e8c681f, ``make pnr-hfs_trk_intake``) holds the two
measurement slots of ``hfs_trk`` and meets every check at its first layout.
Its floorplan held 3,261 instances on a die of 39.7 um square with 1,467
pins, and added 731 TIEHI cells, one for each flop. The die is sized for 40%
of the synthesized area, so the tie cells and the placement buffers bring
the utilization to 50.9%. Neither repair found a setup or hold violation
after the clock tree or after global routing, which left no overflow.
Detailed routing went from 841 violations after its first pass to none after
the fourth, and the run took 9 minutes. The worst setup path at WC runs from
the input ``engine_idle`` straight to the output ``take_coarse`` and keeps
791.3 ps of its 40%. The worst hold path at BC is a flop that holds its own
value (``held_coarse[45]``), and the worst at WC is the removal check of
``rst_n`` at ``held_peak[216]``.

``hfs_acq_echo`` (RTL of 6a95aa8, ``make pnr-hfs_acq_echo``) is its first
layout. Its floorplan held 16,918 instances on a die of 76.9 um square with
633 pins, and added 277 TIEHI cells. Again the hold repair found nothing to
fix after the clock tree or after global routing. Detailed routing went from
3,137 violations after its first pass to none after the fifth and took 48 of
the 81 minutes of the run, at lowered priority on the loaded machine. The
worst setup path at WC runs from the input ``rsp[164]`` straight to the
output ``rsp_taken`` and so has 40% of the cycle. The worst hold path at BC
is a register pair of ``u_metric`` (``path_test[35]`` to
``path_test3[35]``).

The second layout of ``hfs_acq_echo`` (RTL of 5af0ced, the scan on lag
pairs, ``make pnr-hfs_acq_echo``) held 18,328 instances on a die of 80.2 um
square and added 333 TIEHI cells. The hold repair again found nothing to fix
after the clock tree or after global routing, and detailed routing ended
without a violation. The worst setup path at WC is still the port path from
``rsp[164]`` to ``rsp_taken``, and the worst hold path at BC is the register
pair from ``pair_valid`` to ``test_valid`` of the new pair stages.

The third layout of ``hfs_acq_echo`` (RTL of 73562f8, lag pairs across rank
and chunk borders, ``make pnr-hfs_acq_echo`` with ``NUM_CORES=3``) held
18,689 instances on a die of 80.8 um square and added 337 TIEHI cells. The
hold repair found nothing to fix after the clock tree or after global
routing. Detailed routing went from 3,445 violations after its first pass
to none after the fifth, and the run took 41 minutes on the loaded machine.
The worst setup path at WC is still the port path from ``rsp[164]`` to
``rsp_taken``, and the worst hold path at BC is a register pair of
``u_metric`` (``power[19]`` to ``out_power[19]``).

``hfs_sched_taps`` (RTL of 6a95aa8, ``make pnr-hfs_sched_taps``) is the tap
store of ``hfs_sched`` on its own, laid out for its macro pins (see Hold at
macro pins). Its floorplan held 2,113 instances, among them four
fakeregfile_128x64 tiles (1,123.6 um2), on a die of 61.1 um square with 510
pins, and added 590 TIEHI and 68 TIELO cells. The hold repair found nothing
to fix after the clock tree or after global routing. Detailed routing went
from 690 violations after its first pass to none after the fourth, and the
whole run took about 6 minutes. The worst setup path at WC runs from the
input ``shift[0]`` straight to the output ``rd_data[45]`` and so has 40% of
the cycle. The worst hold path at BC ends on a macro pin, and the worst at WC
is the removal check of ``rst_n`` at ``head_frame[31]``. The four tiles take
95% of the power at WC and 92% at BC.

``hfs_regs_snap`` (RTL of 6a95aa8, ``make pnr-hfs_regs_snap``) is its first
layout. Its floorplan held 16,236 instances on a die of 77.3 um square with
173 pins, and added 27 TIEHI cells. The hold repair found nothing to fix
after the clock tree or after global routing. Detailed routing went from
3,516 violations after its first pass to none after the fifth, and the run
took 21 minutes. The worst setup path at WC runs from the input
``rd_index[0]`` straight to the output ``rd_tap[21]`` and so has 40% of the
cycle. It kept 644.4 ps before placement and keeps 142.0 ps here, mostly
because the read index now reaches the read multiplexer through a tree of
five buffers, which takes 570 ps. The worst hold path at BC is a flop that
holds its own value (``armed``), and the worst at WC is the removal check of
``rst_n`` at ``target[5]``.

``hfs_fft_kernel5`` (RTL of 6a95aa8, ``make pnr-hfs_fft_kernel5``) is its
first layout. Its floorplan held 14,160 instances on a die of 74.1 um square
with 434 pins, and added 7 TIEHI cells. The hold repair found nothing to fix
after the clock tree or after global routing. Detailed routing went from
2,330 violations after its first pass to none after the fourth, and the run
took 15 minutes. The worst setup path at WC runs from the input ``u[95]``
into ``s4_1[46]``. The worst hold path at BC is a register pair of the
pipeline (``s4_1[0]`` to ``s4_2[0]``), and the worst at WC runs from the
input ``u[11]`` into ``x0_1[11]``.

``hfs_fft_kernel7`` (RTL of 6a95aa8, ``make pnr-hfs_fft_kernel7``) is its
first layout. Its floorplan held 28,434 instances on a die of 102.9 um square
with 606 pins, and added 8 TIEHI and 4 TIELO cells. The hold repair fixed two
endpoints with one buffer after the clock tree and found nothing after global
routing. Detailed routing went from 5,282 violations after its first pass to
none after the fifth and took 16 of the 25 minutes of the run. The worst
setup path at WC runs from the input ``u[57]`` into ``s2_1[45]``. The worst
hold path at BC is a register pair of the pipeline (``x0_3[30]`` to
``x0_4[30]``), and the worst at WC runs from the input ``in_valid`` into
``valid_pipe[0]``.

Hold at macro pins
~~~~~~~~~~~~~~~~~~

Before placement the tightest hold paths of ``hfs_corr``, ``hfs_sched`` and
``hfs_regs`` end on a macro pin that a port or a flop drives with no logic
between, and keep 2.0 to 2.1 ps against the macro's 50 ps hold time (see
Results before placement). We laid out the tap store of ``hfs_sched`` on its
own (``hfs_sched_taps``, listed in ``SYNTH_PARTS``) to see the first of these
after routing. Its port ``tap`` is the port of ``hfs_sched`` with no logic
between, so the path from ``tap[48]`` to pin ``waddr_in[0]`` of its tiles and
the port budget behind it are those of the unit. ``make
synth-hfs_sched_taps`` gives 2,113 cells and 1,373.6 um2 with 4 x
fakeregfile_128x64, setup slacks of 547.8 ps (WC) and 809.3 ps (BC), and
2.1 ps of hold at both corners on that path.

After routing (``make pnr-hfs_sched_taps``), every macro pin of
``hfs_sched_taps`` meets hold by at least 15.7 ps at BC and 70.1 ps at WC,
and no hold buffer was needed. Of its 584 macro input pins, 252 are reached
by a timed path. The rest are the clock pins and the write-mask and unused
write-data pins, which are tied. The table groups the pins of the four tiles
by bus, and a tile is named by its row (``g_row[2]`` stands for
``u_taps.g_macro.g_row[2].g_col[0].g_128x64.u_ram``):

============ ==== ======= ======= =============================================
pin bus      pins hold BC hold WC worst path at BC
============ ==== ======= ======= =============================================
``raddr_in`` 28   15.7    88.0    flop ``read_row[2]`` to ``g_row[0]``
                                  ``raddr_in[2]``
``ren_in``   4    31.5    131.1   flop ``read_row[7]`` to ``g_row[2]``
                                  ``ren_in``
``wdata_in`` 188  31.9    70.1    port ``tap[42]`` to ``g_row[2]``
                                  ``wdata_in[41]``
``waddr_in`` 28   38.8    84.4    port ``tap[52]`` to ``g_row[2]``
                                  ``waddr_in[4]``
``wen_in``   4    42.1    96.9    port ``tap[56]`` to ``g_row[2]``
                                  ``wen_in``
============ ==== ======= ======= =============================================

The path from ``tap[48]`` to ``waddr_in[0]`` keeps 43.9 to 94.5 ps at BC and
94.0 to 194.4 ps at WC over the four tiles. On ``g_row[2]`` at BC, where it
is tightest, the flow's input buffer on ``tap[48]`` (a BUFx2) and the wire
behind it add 40.9 ps. The tree adds almost nothing, because the reference
pin is clocked at 69.0 ps and the write clock of the tile at 68.2 ps. The
tightest pin after routing is a read address, which the flop ``read_row[2]``
drives through one inverter. Its 15.7 ps at BC is the flop's clock-to-output
delay (39.8 ps) and the inverter and wire (19.5 ps) less the 50 ps hold time,
with 6.5 ps of skew in its favor. This is the kind of path that ends on the
reader tables of ``hfs_regs``, where a flop drives the macro pin.

The same paths in the whole ``hfs_sched`` face a much longer tree. Its third
attempt (see Attempts) got through global routing before its detailed routing
was killed for lack of memory, and ``make pnr-grt-sta-hfs_sched`` times that design on its
global routes, with estimated parasitics. These figures are no layout result
and will move by a few ps once the nets are routed. The tree runs from 334.4
to 506.2 ps at BC and from 504.3 to 700.9 ps at WC. After the clock tree the
hold repair found 984 failing endpoints, the worst at -142.4 ps on the write
enable of a tile of ``u_bufs.g_store_ant[0].g_store_slot[1].u_store``, and
fixed them with 2,193 hold buffers, and it added 20 more after global routing.
On the global routes all 5,520 timed macro pins meet hold, by at least 1.9 ps
at BC and 164.4 ps at WC. By RAM wrapper, with the tiles named by their row
as above (slack in ps):

================================================= ===== ===== ======= ======= ====================================================
RAM wrapper                                       tiles pins  hold BC hold WC worst path at BC
================================================= ===== ===== ======= ======= ====================================================
``u_bufs.g_chan[1].u_chan``                       2     90    1.9     165.8   ``u_bufs.chan_req_q[50]`` to ``g_row[1]``
                                                                              ``wd_in[3]``
``u_bufs.g_store_ant[1].g_store_slot[0].u_store`` 21    882   12.1    172.9   ``u_bufs.store_req_q[100]`` to ``g_row[7]``
                                                                              ``wd_in[6]``
``u_taps.u_taps``                                 4     252   20.8    164.4   ``u_taps.read_row[0]`` to ``g_row[2]``
                                                                              ``raddr_in[0]``
``u_bufs.u_scratch``                              2     90    29.0    179.3   ``u_bufs.scratch_req_q[28]`` to ``g_row[0]``
                                                                              ``wd_in[28]``
``u_bufs.u_out``                                  30    1,470 42.6    174.3   ``u_bufs.out_req_q[48]`` to ``g_row[20]``
                                                                              ``ce_in``
``u_bufs.g_chan[0].u_chan``                       2     90    46.2    223.0   ``u_bufs.chan_req_q[38]`` to ``g_row[1]``
                                                                              ``addr_in[6]``
``u_bufs.g_store_ant[0].g_store_slot[1].u_store`` 21    882   54.5    256.8   ``u_bufs.store_req_q[64]`` to ``g_row[20]``
                                                                              ``wd_in[17]``
``u_bufs.g_store_ant[0].g_store_slot[0].u_store`` 21    882   57.9    225.1   ``u_bufs.store_req_q[29]`` to ``g_row[12]``
                                                                              ``wd_in[29]``
``u_bufs.g_store_ant[1].g_store_slot[1].u_store`` 21    882   80.8    254.9   ``u_bufs.store_req_q[171]`` to ``g_row[6]``
                                                                              ``wd_in[30]``
================================================= ===== ===== ======= ======= ====================================================

Every worst path starts in a flop. The tightest, at 1.9 ps, runs from
``u_bufs.chan_req_q[50]`` through three hold buffers to the channel buffer,
whose tile is clocked 59.8 ps after that flop. The path from ``tap[48]`` to
``waddr_in[0]`` needed eight hold buffers in the whole unit, because the tile
of row 0 is clocked 67.2 ps after the reference pin, and it keeps 98.0 to
211.5 ps at BC and 307.8 to 500.5 ps at WC over the four tiles. The repair
aims at a margin of zero, so the 1.9 ps at BC may not survive detailed
routing.

The reader tables of ``hfs_regs`` were timed after routing in
``hfs_regs_commit`` (``make pnr-hfs_regs_commit``). Its six macros have 464
timed input pins, and every one meets hold by at least 42.8 ps at BC and
156.5 ps at WC. The flow repairs hold after the clock tree and again after
global routing, both times on estimated parasitics, and detailed routing does
no repair. With the default margin of zero, the routed layout of 4395782
missed hold by up to 15.2 ps at BC on the reader-table write data, where a
flop drives the pin with little logic between and the single-corner macro
model keeps its full 50 ps hold time. The configuration therefore gives this unit
a hold margin of 25 ps (``HOLD_SLACK_MARGIN``). The repair then inserted 137
hold buffers after the clock tree and 87 after global routing. The tightest
pins of the reader tables and banks (slack in ps):

===================================== ==== ======= ======= ======================================
macro and pin bus                     pins hold BC hold WC worst path at BC
===================================== ==== ======= ======= ======================================
``u_banks`` row 0, ``ren_in``         1    42.8    188.2   ``issue_q[8]``
``u_banks`` row 1, ``raddr_in``       7    43.8    157.9   ``issue_q[2]`` to ``raddr_in[2]``
``u_pnr_table``, ``ce_in``            1    45.2    217.9   ``pnr_index_q[1]``
``u_pnr_table``, ``wd_in``            18   46.1    212.9   ``lookup_state_q[4]`` to ``wd_in[13]``
``u_acq_table``, ``wd_in``            18   51.3    218.5   ``lookup_state_q[4]`` to ``wd_in[13]``
===================================== ==== ======= ======= ======================================

The macro-pin paths below have not been timed after detailed routing. The
hold column is their slack before placement:

============= ================================================================ ===============
unit          path                                                             hold (ps)
============= ================================================================ ===============
``hfs_corr``  port ``sym[0]`` to ``g_ring[0].u_ring``, pin ``wd_in[0]``, and    2.1
              every other pin of the sample-ring macros
``hfs_chest`` ``g_lane[1].u_lane.bank`` to ``g_lane[1].u_lane.u_average``,      13.3
              pin ``addr_in[9]``, and every other macro pin of both lanes
``hfs_sched`` port ``tap[48]`` to ``u_taps.u_taps``, pin ``waddr_in[0]``, and   2.1
              every other macro pin of the unit, so far timed on global
              routes only (above)
============= ================================================================ ===============

The sample rings of ``hfs_corr`` sit in the rest of the unit beside
``hfs_corr_lanes``, and that rest has not been synthesized on its own. The macros of
``hfs_chest`` sit in ``hfs_chest_lane`` (94,448 cells), more than twice what
this machine can lay out.

Attempts
~~~~~~~~

Every layout tried since the ``hfs_fe`` and ``hfs_pnr`` rows, with the
commit of its RTL and the step where it ended. The rows of 6a95aa8 ran under
the reference pin, the rows of 2c66ec1 under the virtual clock and the
earlier ones under the first constraints:

=================== ======= ============================== ====================== ==========================================
unit                RTL     make target                    ended in               result
=================== ======= ============================== ====================== ==========================================
``hfs_sched``       600052e ``pnr-hfs_sched``              detailed placement     a BUFx16f inside a RAM tile array not placed
``hfs_sched``       88fa367 ``pnr-hfs_sched``              clock tree             clock buffer ``clkbuf_leaf_16_clk`` not
                                                                                  placed
``hfs_trk``         88fa367 ``pnr-hfs_trk``                clock tree             hold repair stopped at the buffer limit,
                                                                                  2,940 endpoints, worst -277.5 ps
``hfs_trk``         2c66ec1 ``pnr-hfs_trk``                final report           routed, 0 DRC, hold at BC -42.9 ps at 280
                                                                                  output endpoints, every check met when
                                                                                  timed again (Results)
``hfs_acq_peak``    2c66ec1 ``pnr-hfs_acq_peak``           global routing         337 overflows left
``hfs_acq_peak``    2c66ec1 ``pnr-hfs_acq_peak``           clock tree             hold repair stopped at the buffer limit,
                            ``CORE_UTILIZATION=20``                               -50.1 ps left
``hfs_acq_lock``    2c66ec1 ``pnr-hfs_acq_lock``           detailed routing       stopped to free memory
``hfs_acq_lock``    6a95aa8 ``pnr-hfs_acq_lock``           final report           routed, every check met (Results)
``hfs_acq_lock``    e8c681f ``pnr-hfs_acq_lock``           final report           routed, every check met (Results)
``hfs_trk_timing``  e8c681f ``pnr-hfs_trk_timing``         final report           routed, 0 DRC, setup at WC -661.9 ps at
                                                                                  29 input-to-output paths (Results)
``hfs_trk_carrier`` e8c681f ``pnr-hfs_trk_carrier``        final report           routed, 0 DRC, setup at WC -101.1 ps at
                                                                                  the input-to-output path into ``fine_ok``
``hfs_trk_intake``  e8c681f ``pnr-hfs_trk_intake``         final report           routed, every check met (Results)
``hfs_trk_timing``  de46bc5 ``pnr-hfs_trk_timing``         placement              stopped after the floorplan, 51.9 ps left
                                                                                  into ``timing_part_im[32]``
``hfs_trk_engine``  de46bc5 ``pnr-hfs_trk_engine``         placement              stopped for the RTL change of 8b168fa
``hfs_trk_timing``  8b168fa ``pnr-hfs_trk_timing``         final report           routed, every check met (Results)
``hfs_trk_engine``  8b168fa ``pnr-hfs_trk_engine``         final report           router killed at 20% of its first pass
                                                                                  when the machine ran out of memory,
                                                                                  resumed from the global route, every
                                                                                  check met (Results)
``hfs_trk_carrier`` 8b168fa ``pnr-hfs_trk_carrier``        final report           routed, every check met (Results)
``hfs_acq_echo``    6a95aa8 ``pnr-hfs_acq_echo``           final report           routed, every check met (Results)
``hfs_acq_echo``    5af0ced ``pnr-hfs_acq_echo``           final report           routed, every check met (Results)
``hfs_acq_echo``    73562f8 ``pnr-hfs_acq_echo``           final report           routed, every check met (Results)
``hfs_acq_peak``    6a95aa8 ``pnr-hfs_acq_peak``           detailed routing       stopped for lack of time, 1,361 violations
                                                                                  after the first pass, no hold repair needed
``hfs_sched_taps``  6a95aa8 ``pnr-hfs_sched_taps``         final report           routed, every check met (Results)
``hfs_sched``       6a95aa8 ``pnr-hfs_sched``              detailed routing       killed for lack of memory (about 21 GB)
                                                                                  at 40% of the first pass, timed on global
                                                                                  routes by ``pnr-grt-sta-hfs_sched``
``hfs_regs_snap``   6a95aa8 ``pnr-hfs_regs_snap``          final report           routed, every check met (Results)
``hfs_fft_kernel5`` 6a95aa8 ``pnr-hfs_fft_kernel5``        final report           routed, every check met (Results)
``hfs_fft_kernel7`` 6a95aa8 ``pnr-hfs_fft_kernel7``        final report           routed, every check met (Results)
``hfs_regs_commit`` 4395782 ``pnr-hfs_regs_commit``        final report           routed, 0 DRC, no unrouted net, 41,821
                                                                                  cells, setup at WC -3.3 ps at 2 endpoints,
                                                                                  hold at BC -15.2 ps at 8 macro pins
``hfs_regs_commit`` 13ae829 ``pnr-hfs_regs_commit``        final report           routed, every check met (Results)
=================== ======= ============================== ====================== ==========================================

The layout of ``hfs_regs_commit`` on 4395782 (the reader tables and
phase-table banks of ``hfs_regs``, with their six macros) routed without a
violation at 42.1% utilization, but missed setup at WC by 3.3 ps on two paths
from the input ``shadow[200]`` into ``u_slip_index.rdata``, and hold at BC on
eight write-data pins of the two reader-table macros (worst -15.2 ps, from
``lookup_state_q[3]`` into ``u_pnr_table`` pin ``wd_in[12]``). The entry count
then ran from the ``shadow`` port through the slip-map insert into the
slip-index RAM, behind the 70% input budget. On 13ae829 the sequencer takes
the head period and the entry count from registers loaded when it checks the
shadow set, and the unit has the hold margin described under Hold at macro
pins. That layout meets every check.

Two more runs on 2c66ec1 are left out of the table. The first runs of
``make pnr-hfs_trk`` and ``make pnr-hfs_acq_peak`` had a virtual clock that
carried its 250 ps as network latency, which clock tree synthesis drops when
it marks every clock propagated. Both were stopped (in synthesis and in
global routing) and run again with the latency as source latency.

The first two attempts at ``hfs_sched`` failed in placement. The first ran with the
default search of detailed placement and stopped after 38 minutes, because a
BUFx16f that repair_design had inserted on a four-pin net lay inside a block
of 68 fakeram7_128x64 tiles of ``u_bufs.u_out`` (112 um by 329 um) with no
free row within reach. The second attempt ran with the 110 um search:

=================================== =====================================
step                                result
=================================== =====================================
floorplan                           29,349 instances, 124 macros, die
                                    406.9 um square, 40% utilization
global placement                    25 minutes
repair_design                       1,247 buffers inserted in 710 nets
detailed placement                  all 38,361 cells placed, 58 minutes
clock tree                          built, then one clock buffer
                                    (``clkbuf_leaf_16_clk``) not placed
=================================== =====================================

The clock tree step legalizes its own buffers with a second call of detailed
placement, which takes no arguments from the configuration and searches only
the default 27 um, so the run stopped there after 1 hour 53 minutes. Both
failures come from the packing of the RAM tiles with channels that hold no
row, which is why the third attempt widened the halo rather than the search.

The third attempt (RTL of 6a95aa8, ``make pnr-hfs_sched``) ran with the
3 um halo and the rows cut 1 um from a macro. The macro placer kept 118 of
the 124 tiles exactly 6 um from their nearest neighbor, so every channel held
rows, and the run passed both steps where the earlier attempts had stopped:

=================== ===========================================================
step                result
=================== ===========================================================
floorplan           28,831 instances and 3,354 tie cells, 124 macros, die
                    406.8 um square with 3,140 pins, 40% utilization
macro placement     4 minutes
global placement    6 minutes
repair_design       873 buffers inserted in 494 nets
detailed placement  every cell placed, none moved more than 11.8 um,
                    2 minutes
clock tree          built in 2 minutes, hold repair of 984 endpoints (worst
                    -142.4 ps) with 2,193 buffers
global routing      no overflow, hold repair of 18 endpoints (worst -19.0 ps)
                    with 20 buffers, 6 minutes
detailed routing    killed by the kernel for lack of memory after 17 minutes,
                    at 40% of the first pass (3,395 violations)
=================== ===========================================================

The router held about 21 GB of the 24 GB of this machine when it was
killed. The run took 24 minutes up to detailed routing, with four threads
on an otherwise busy machine. The wider halo thus fixes the placement of
``hfs_sched``, and what is left is the memory of its router. ``hfs_sched``
is a miss after three attempts. Its best figure is the third attempt, which
is placed, has its clock tree and hold repair, and meets setup and hold on
its global routes (see Hold at macro pins). A fourth attempt needs a
machine with more free memory, and it can resume from the saved global
route rather than start over.

The first ``hfs_trk`` attempt failed in the hold repair after the clock tree,
which found 2,940 endpoints with hold violations (worst -277.5 ps, at
``u_timing.nominal_q[30]``, and many at ``u_intake.held_peak`` and
``u_intake.held_coarse``) and stopped at the resizer's buffer limit after
8,979 hold buffers. These are registers loaded straight from input ports.
The ports were timed against the core clock at the port, so an input could
change 52.1 ps after the clock edge while the flop behind it was clocked
about 300 ps after that edge. The second attempt, against a virtual clock of
250 ps, needed 101 hold buffers after the clock tree and 388 after global
routing, and missed hold at BC at its outputs (Results). ``hfs_trk`` is a
miss after two layouts. Its best figure is the second layout, which is
routed with no DRC violation and meets every check when it is timed under
the reference pin.

``hfs_acq_peak`` is a miss after two attempts, and both failures come from
its size under the virtual clock. Its 4,829 cells and 1,082 pins gave a die
of 44.1 um square at 40% utilization. Its tree ran 86.4 to 109.3 ps at BC
right after clock tree synthesis, so every output that a flop drives with
little logic between failed hold against the neighbor's 250 ps. The hold
repair after the clock tree fixed 879 output endpoints (worst -103.3 ps)
with 931 buffers, and global routing then ended with 337 overflows. The
second attempt (``make pnr-hfs_acq_peak CORE_UTILIZATION=20``, die 61.6 um
square) started from 879 endpoints at -95.5 ps and stopped in the hold
repair, at the resizer's buffer limit after 1,510 buffers, with -50.1 ps
left at ``best_value[77]``. Its best figure is the first attempt, which met
hold after the clock tree.

The first attempt at ``hfs_acq_lock`` passed the clock tree, where the hold
repair fixed 925 output endpoints (worst -81.3 ps) with 2,508 buffers, and
global routing, with no overflow and 614 more hold endpoints fixed with 651
buffers. It was stopped in the first pass of detailed routing (1,805
violations at 70%), because the two detailed routers running then left less
than the 6 GB of free memory that the other jobs needed. The second attempt
is the row in Results.

The third attempt at ``hfs_acq_peak`` (RTL of 6a95aa8, ``make
pnr-hfs_acq_peak``) is the first under the reference pin, at the default 40%
utilization (die 44.1 um square). The hold repair found no violation after
the clock tree or after global routing, where the first attempt had needed
931 buffers, and global routing left no overflow, where the first attempt
had left 337. Detailed routing left 1,361 violations after its first pass,
and the run was stopped in the second pass because it could not end in the
time that was left. It did not fail, and its routing is not finished.

``hfs_regs_snap``, ``hfs_fft_kernel5`` and ``hfs_fft_kernel7`` were laid out
for the first time, one after the other once the third attempt at
``hfs_sched`` had stopped, and each met every check at its first attempt. A
third attempt at ``hfs_trk`` whole has not been run, because its four
sub-units are now laid out on their own and meet every check. The other
sub-units and the remainders have not been laid out.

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
prints the first unknown or differing cycle of each output as it happens, and
the count of checked cycles every thousand cycles.

The netlist must come from the same tree as the test. ``make gate`` takes it
from ``$(BUILD)/synth`` and synthesizes the unit first where it is missing, so
a netlist left from older RTL must be removed (or the unit synthesized again)
before the check. Every netlist here is of the large build. The rows of
6a95aa8 ran in this round on the netlists of the tables above, with the unit
tests as they stood from 1c59594 to 2f75590 (for ``gate-eq`` and ``gate-fe``
the testbenches that call the model over DPI). The ``gate-trk`` row is of
4e1eb9f, netlist and test, and the RTL of the tracking unit has not changed
since. ``gate-pnr`` ran on a netlist of a2ef11b (``make synth-hfs_pnr``).
``gate-fft`` ran on the netlist of this release in the tables above. The
``gate-rsmp`` and ``gate-corr`` rows are of the netlists of 6a95aa8 and were
not run to their end on this release (see below). Cycles counts the checked
clock edges:

========== ======= ========================================== ====== ===========================================================
test       RTL     stimulus                                   cycles result
========== ======= ========================================== ====== ===========================================================
gate-fe    6a95aa8 ``fe_bittrue``, first 40 us                16,270 pass
gate-sched 6a95aa8 ``sched_own``, first 100 us                9,995  pass
gate-trk   4e1eb9f ``corr_vectors_two``, first 200 us         99,995 pass
gate-eq    6a95aa8 ``eq_large``, first 60 us                  29,995 pass
gate-pnr   a2ef11b ``pnr_fh420``, whole test (23 us)          11,284 pass
gate-regs  6a95aa8 ``regs_table_enables``, whole test (18 us) 9,015  pass
gate-rsmp  6a95aa8 ``rsmp_reset``, first 10,000 cycles        9,995  fail, unknown bits on ``half_iq`` and ``sym_iq`` in every cycle, none different
gate-rsmp  a2afdad ``rsmp_reset``, first 10,000 cycles        9,995  pass
gate-corr  6a95aa8 ``corr_vectors_two``, first 50 us          24,995 fail, unknown bits on ``rsp`` (20,400 cycles) and ``rsp_value`` (21,642), none different
gate-corr  a2afdad ``corr_vectors_two``, first 50 us          24,995 pass
gate-fft   a2afdad ``fft_job``, first 250 us                  24,996 pass
gate-regs  9a1dea9 ``regs_table_enables``, whole test (18 us) 9,015  pass, platform-like macro models
gate-regs  a2afdad ``regs_table_enables``, whole test (18 us) 9,015  fail on the platform-like macro models, ``tbl_acq_rsp`` and ``tbl_pnr_rsp`` unknown one cycle after a read while their index is held
gate-sched 9a1dea9 ``sched_own``, first 100 us                9,995  pass, platform-like macro models
gate-corr  9a1dea9 ``corr_vectors_two``, first 50 us          24,995 pass, platform-like macro models
gate-pnr   9a1dea9 ``pnr_fh420``, whole test (23 us)          11,284 pass
gate-fft   9a1dea9 ``fft_job``, first 250 us                  24,996 pass
gate-rsmp  9a1dea9 ``rsmp_reset``, first 10,000 cycles        9,995  pass
gate-trk   9a1dea9 ``corr_vectors_two``, first 200 us         99,995 pass
gate-regs  d380bea ``regs_table_enables``, whole test (18 us) 9,015  pass, platform-like macro models
gate-sched d380bea ``sched_own``, first 100 us                9,995  pass, platform-like macro models
gate-corr  d380bea ``corr_vectors_two``, first 50 us          24,995 pass, platform-like macro models
gate-fe    d380bea ``fe_bittrue``, first 40 us                16,270 pass
gate-pnr   d380bea ``pnr_fh420``, whole test (23 us)          11,284 pass
gate-acq   d380bea ``tb_sync`` dpll mode, first 25,000 cycles 24,995 pass
gate-chest d380bea ``chest_large``, first 8,000 cycles        7,995  fail, ``tap`` (1,414 cycles) and ``cir_done`` (3,572) unknown while their valid is low, every valid beat known and equal
gate-trk   ed3366a ``corr_vectors_two``, first 200 us         99,995 pass, tracking RTL of this release
gate-acq   e8c681f ``tb_sync`` dpll mode, first 25,000 cycles 24,995 pass, platform-like macro models
gate-chest e8c681f ``chest_large``, first 8,000 cycles        7,995  pass, platform-like macro models
gate-trk   e8c681f ``corr_vectors_two``, first 200 us         99,995 pass, netlist of ``make synth-hfs_trk`` on this release
gate-trk   8b168fa ``corr_vectors_two``, first 200 us         99,995 pass, netlist of ``make synth-hfs_trk`` with the engine split out
gate-acq   4e38019 ``tb_sync`` dpll mode, first 25,000 cycles 24,995 pass, platform-like macro models, RTL of this release
gate-chest 4e38019 ``chest_large``, first 8,000 cycles        7,995  pass, platform-like macro models, RTL of this release
gate-regs  13ae829 ``regs_table_enables``, whole test (18 us) 9,015  pass, platform-like macro models, RTL of this release
========== ======= ========================================== ====== ===========================================================

The rows of 9a1dea9 ran on netlists of that RTL with macro models that follow
the X rules of the platform's own fakeram models: read data is unknown after
every edge without a read, and an unknown enable or address makes the whole
array unknown. Earlier rows used models that held the read data, which is what
the RAM wrappers promise but not what the macros do, so they could not show
that the macro branch of the wrappers passed the tile output through. The
wrappers now hold the word of the last read themselves. ``gate-fe`` and
``gate-eq`` (no macros, RTL unchanged) were not run again.

The check found flops without reset that reach an output in four units. The
read port of ``hfs_async_fifo`` showed the unreset array on ``fifo_rdata``
for 287 cycles after reset, and ``gate-fe`` passes since the port reads zero
while its valid is low (89ef941). The last stage of the equalizer pipeline
showed unknown bits on ``out_word`` until ``out_word`` was made to read zero
without its valid (e019d7c). In ``hfs_sched`` the output stage reached
``m_axis_tdata`` and ``m_axis_tuser`` while TVALID was low, and the scratch
macro's read data reached ``fft_scr_rdata`` before its first read. Since
fcddd10 the stream beat reads zero without TVALID and the scratch word is
passed only in the cycle that answers its read.

``hfs_pnr`` failed on 88fa367 with unknown bits on ``rsp``, ``tap_rd``,
``tbl_rd`` and ``mem``, from job fields without reset and from unwritten chip
bits that chose the sign of a zero term. Since 4b4e665 the job fields and the
response that reach the outputs are reset and a lane without a hit reads no
chip, and ``gate-pnr`` passed on the netlist of that commit.

On 6a95aa8 ``gate-pnr`` failed again, with 5 cycles of unknown bits on
``mem`` and no known value that differed from the RTL. The first was a write
about 0.9 us into the test whose word should read 0x6ec50079f590 and read
0x6ec50079XXX0, where X marks a hex digit with unknown bits. A dump of the
netlist showed ``own_word`` and the rounded sums known at the finish before
it, but ``partner_word`` not yet loaded, and 7 bits of the re word of lane 2
came out of ``finish`` unknown.
Two RTL runs with different seeds give the same 8,141 values on ``mem``, so
the RTL output does not depend on the unloaded word. The end pass never reads
a partner, and only the netlist lets its unknown bits through the fold term or
the saturation compare. ``own_word`` and ``partner_word`` are now reset with
the other job state.

With that change alone the check still failed, with 3 cycles of unknown bits
in the re word on ``mem``. This time bit 19 of the lane 3 sum ``acc_re`` stayed
unknown from power-on, although the first tap of every block starts the sum
afresh. The netlist builds the next value of that bit from the flop and from
its own inverse, which gives 0 in silicon but stays unknown in simulation, so
the sum never left the unknown state. ``acc_re`` and ``acc_im`` are now reset
too. Neither change alters a value that the unit writes, and the PN-removal
unit tests and the top-level bit-true tests give the same results as before.
With both changes ``gate-pnr`` passes.

``hfs_rsmp``, ``hfs_corr`` and ``hfs_fft`` were checked for the first time in
this round, and all three fail without a known value that differs from the
RTL. In ``hfs_rsmp`` the re word of antenna 0 is unknown on ``half_iq`` and
``sym_iq`` in every checked cycle. The cause is the one found in ``hfs_pnr``.
Bit 73 of the matched filter sums ``u_mf.acc_q`` (bit 35 of one sum of
antenna 0) has no reset, and the netlist builds its next value from the flop
and from its own inverse, so the first product of a sample never clears it in
simulation. In ``hfs_corr`` the response registers ``rsp`` and
``rsp_value`` of ``u_lanes`` have no reset and are unknown from reset to the
first response, about 20,400 cycles in. Worse, 23 of the 96 response beats
in the stretch carry unknown bits in ``rsp_value`` while ``rsp_valid`` is high.
They come from the lane sums ``lane_sum`` and ``half_sum``, which have no
reset either and still hold unknown bits when the first correlations are
emitted, although every lane starts its sum afresh. The netlist feeds each of
these flops back into its own next value along two paths, one of them
inverted, as in ``hfs_pnr``. We have not traced this to the gate that keeps
the unknown, so the same cause is likely but not shown. In ``hfs_fft`` the
write data of ``scratch_req`` is taken from the output register of
``u_scale``, which has no reset, and it is unknown for 5 cycles after reset
while the enable is low.

Since this release the matched filter sums ``acc_q`` and the output word
``half_iq`` of ``hfs_rsmp`` are reset, as are the lane sums, the lane energies
and the response registers of ``hfs_corr_lanes``. The write data of
``hfs_fft`` reads zero while the write enable is low. No value that a unit
writes or marks valid changes, and the unit tests of the three units and the
top-level bit-true tests (``make test-top_bittrue``, ``make
test-top_bittrue_large``) give the same results as before. ``gate-fft`` passes.
``half_iq`` was found by a first run with the sums reset. It had no reset
either, so ``half_iq`` and ``sym_iq`` were unknown from reset to the first
filter output (120 cycles) and known after that. On the netlists of a2afdad
``gate-rsmp``, ``gate-corr`` and ``gate-fft`` pass.

What was not run
----------------

Of the units and sub-units laid out, ``hfs_acq_lock``, ``hfs_acq_echo``,
``hfs_trk_intake`` and ``hfs_regs_commit`` are of the RTL of this release and
meet every check, and so do ``hfs_trk_timing``, ``hfs_trk_carrier`` and
``hfs_trk_engine`` on 8b168fa, which cover the rest of ``hfs_trk``. ``hfs_fe`` and ``hfs_pnr`` are of older RTL (c2dc4a7 and 600052e)
and of the first port constraints, ``hfs_trk`` whole is of 2c66ec1 and meets
every check when timed again under the present constraints, and
``hfs_sched_taps`` is of d380bea (its RTL unchanged since), and
``hfs_regs_snap``, ``hfs_fft_kernel5`` and ``hfs_fft_kernel7`` are of 6a95aa8.
No layout needed an ECO or a metal change, so none is kept. ``hfs_sched`` is a miss after three
attempts, the last of which was placed and stopped in detailed routing for
lack of memory, and ``hfs_acq_peak`` has not been routed to the end in three
attempts. The other sub-units and the remainders have not been laid out, and
no unit of the small build has been laid out. Of the hold paths of 2.0 to
2.1 ps into macro pins before placement, those of the tap store of
``hfs_sched`` and of the reader tables of ``hfs_regs`` have been timed after
routing, in the sub-units laid out on their own. The whole ``hfs_sched`` has
been timed on its global routes only, and the paths of ``hfs_corr`` have not
been timed after placement.

Every unit of both builds was synthesized on 6a95aa8. The units changed in
this release were synthesized again on their new RTL for the large build
(``hfs_fe``, ``hfs_fe_hold``, ``hfs_trk``, ``hfs_pnr``, ``hfs_acq``,
``hfs_rsmp``, ``hfs_corr`` and ``hfs_fft``), and of these only ``hfs_trk`` and
``hfs_pnr`` for the small one, so the small build's whole-block figures use
the ``hfs_rsmp``, ``hfs_corr``, ``hfs_acq`` and ``hfs_fft`` netlists of
6a95aa8. Of the sub-units, ``hfs_corr_lanes`` and ``hfs_rsmp_mf`` were not
synthesized again and their rows are of older RTL and the earlier constraint
file. The other sub-units and the remainders were only timed again, so
``hfs_acq-rest`` is of older RTL. The remainders of ``hfs_corr``,
``hfs_rsmp`` and ``hfs_chest`` have not been measured, and no sub-unit of the
small build has been synthesized.

The gate-level check ran in this round on the netlists of ``hfs_fe``,
``hfs_sched``, ``hfs_regs`` and ``hfs_eq`` of 6a95aa8, of ``hfs_pnr`` of
a2ef11b, and for the first time on ``hfs_rsmp``, ``hfs_corr`` and
``hfs_fft``, which failed on 6a95aa8 and pass on a2afdad (see Gate-level
reset check). ``gate-acq``, ``gate-chest`` and ``gate-regs`` ran on
netlists of this release and pass. No top-level test was run on a netlist.
