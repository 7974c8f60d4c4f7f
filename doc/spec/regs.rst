Register block (hfs_regs)
=========================

``hfs_regs`` holds two copies of the configuration. Software writes the shadow
set through APB, and the active set drives ``cfg`` (``hfs_regset_t``) to the
rest of the core. A commit copies the shadow set into the active set, at a
frame boundary while the receiver is locked and at once while it is not. When a
commit changes the head mode, the block first walks the PN generator through
its period to check the polynomial, and after the copy rebuilds the tables that
``hfs_acq`` and ``hfs_pnr`` read. This section gives that sequence to the bit
and to the cycle. The register map and the APB behaviour are in the interface
document.

Commit sequence
---------------

A commit is requested by writing 1 to ``COMMIT.REQUEST``. From the cycle after
that write until the sequence ends, ``COMMIT_STATUS.BUSY`` is set and the shadow
set and the staging bank are frozen (writes to them answer PSLVERR and change
nothing). The sequencer runs through the states below. We call the commit a
*mode commit* when any of ``acq.mode.degree``, ``acq.mode.pre_len``,
``acq.mode.post_len``, ``acq.pn_taps``, ``acq.pn_base`` or ``acq.phase_count``
differs between the shadow and the active set, when the staging bank was
written since the last accepted commit (``STAGING_DIRTY``), or when the derived
tables are not valid (``TABLES_VALID`` is 0, as after reset).

========== ===================== ================================================
state      cycles                action
========== ===================== ================================================
CHECK      1                     static checks of the frozen shadow set
WALK       L + 1 (mode commit)   generator walk and primitivity verdict
PENDING    1 or more             wait for the boundary while locked
ENTRIES    257 (mode commit)     shift lookup, staging refill, slip insertion
WRAP       1 (mode commit)       insertion of the wrap difference
RUNS       N (mode commit)       longest run of ambiguous differences
DONE       1 (mode commit)       tables valid, run length latched
========== ===================== ================================================

Here L = 2^degree - 1 and N = ``phase_count`` of the shadow set, which is the
active set's value once the commit is applied. A commit that fails the static
checks leaves CHECK for idle. A walk that fails the verdict leaves WALK for
idle after its L + 1 cycles. In both cases nothing is applied, ``REJECTED`` and the
cause bits are set, ``STAGING_DIRTY`` keeps its value and ``CONFIG_ERROR`` is
raised in the interrupt status.

PENDING applies the commit in its first cycle in which the receiver is not
locked (``acq_status.state`` is not ``HFS_ACQ_LOCKED``) or ``frame_valid`` is
high. A boundary that falls in the request cycle, in CHECK or in WALK is not
used. The copy happens on the clock edge that ends that PENDING cycle, so
``cfg`` holds the new set from the next cycle on, and ``cfg_commit`` is high
for exactly that one cycle. ``mode_commit`` is high in the same cycle for a
mode commit. A unit that samples ``cfg`` together with ``frame_valid`` (the
per-frame snapshot in ``hfs_sched``) therefore still sees the old set for the
head that triggered the commit, and the next head is the first one with the
new set.

A commit that is not a mode commit ends with PENDING. Its BUSY time is 2
cycles while unlocked. A mode commit while unlocked is busy for
L + N + 262 cycles in total (CHECK 1, WALK L + 1, PENDING 1, ENTRIES 257,
WRAP 1, RUNS N, DONE 1). For example, FH420 with a 225-entry table keeps BUSY
high for 255 + 225 + 262 = 742 cycles. While locked, PENDING adds the wait for
the boundary. ``COMMIT_DONE`` (accepted) or ``CONFIG_ERROR`` (rejected) reads
as set in the interrupt status from the first cycle after the last busy
cycle.

Static checks
-------------

The checks read the frozen shadow set and the candidate bank, which is the
staging bank when ``STAGING_DIRTY`` is set and the active bank otherwise. They
run on every commit. A commit is rejected with the cause bit shown when:

============ ====================================================================
cause        rule
============ ====================================================================
ERR_LENGTH   degree is not 8 or 9, or pre_len > L, or post_len > L, or
             pre_len + L + post_len > 945, or margin > pre_len + post_len
ERR_COUNT    phase_count is 0 or greater than 256
ERR_ENTRY    pn_base or a candidate entry k < phase_count is 0, or is 256 or more
             at degree 8
============ ====================================================================

The margin rule keeps the circular-correlation window of L symbols, which ends
``margin`` symbols before the body, inside the head. ERR_COUNT and ERR_ENTRY
are evaluated only when ERR_LENGTH is clear (ERR_ENTRY needs the degree).

Margin bound
------------

A write of ``ACQ_PHASE`` whose ``MARGIN`` field would exceed 54 answers
PSLVERR and changes nothing, so the shadow set never holds a larger margin and
the margin rule of the static checks applies below the bound. The bound comes
from the PN-removal share of the frame. With 64 nonzero taps in both heads and
an echo at G, the longest PN-removal job must stay within 33,000 cycles at
FH945 and 16,000 at FH420, and its length grows with the margin because the
rows of the frame store do.

====== ======= ======================= ==================================================
mode   margin  longest job (cycles)    measured by
====== ======= ======================= ==================================================
FH945  54      32,978                  ``make test-pnr_fh945_margin54``
FH945  55      33,042                  the same testbench with ``-GMARGIN=55``
FH420  63      15,941                  ``make test-pnr_fh420_margin63``
FH420  64      16,005                  the same testbench with ``-GMARGIN=64``
====== ======= ======================= ==================================================

One bound serves every mode, so FH420 gives up the margins from 55 to 63
that its own share would allow. The field is 8 bits wide (``MARGIN_W``), and
pre_len + post_len reaches 434 at FH945, so neither limit binds before this
one. ``regs_map`` writes the bound and one more, and checks every walking one
of the field against it.

Generator walk
--------------

The walk uses the generator step of ``hfs_lfsr`` (section on shared leaves)
with the shadow ``degree`` and ``pn_taps``, so the shifts agree with the chips
that the head-chip generator produces. Let x_0 = ``pn_base`` and
x_(j+1) = step(x_j). In walk cycle j (j = 0 to L - 1) the reverse map is
written with rev[x_j] = j, walk cycle L compares x_L, and the verdict needs
all of:

* x_j is not 0 for every j in 0 to L - 1,
* x_j differs from x_0 for every j in 1 to L - 1,
* x_L equals x_0.

With a nonzero ``pn_base`` of ``degree`` bits (guaranteed by the static
checks) a polynomial passes exactly when it is primitive, because the sequence
then returns to its start after L steps and not before. A failed verdict sets
ERR_POLY.

Derived tables
--------------

After the copy the tables are rebuilt from the active bank, which after a swap
is the bank that was staged. The banks swap only when ``STAGING_DIRTY`` was
set, so a later commit of unrelated registers never brings an old table back.
The new staging bank is then refilled from the active one, and software always
edits a copy of the table in force.

Let e_k be active entry k and s_k its shift. In ENTRIES cycle c (c = 0 to 256)
the bank RAM is read at entry c + 1 (c up to 254), the reverse map is read at
address e_c (c up to 255), and entry c - 1 (c from 1) is written to both banks
and to the reader tables with its shift. The table is filled as:

* s_k = rev[e_k] for k < N,
* s_k = 0 for N <= k < 256.

The slip map has one entry per difference d in 0 to L - 1, each with a ``hit``
bit, an ``ambiguous`` bit and an 8-bit ``index``, all cleared on the copy. The
successive differences are d_i = (s_(i+1) - s_i) mod L for i = 0 to N - 2, and
the wrap difference d_(N-1) = (s_0 - s_(N-1)) mod L. Every d_i is inserted in
order of i (d_0 to d_(N-2) during ENTRIES, d_(N-1) in WRAP). Inserting d with
index (i + 1) mod N does:

* when slip[d].hit is 0: hit = 1, ambiguous = 0, index = (i + 1) mod N,
* when slip[d].hit is 1: ambiguous = 1, index unchanged.

An ambiguous entry therefore keeps the index of the first i that produced it.
For a table of one entry, d_0 = 0 with index 0.

RUNS visits i = 0 to N - 1 and reads a_i = slip[d_i].ambiguous. The longest
run ``AMB_RUN`` is the longest cyclic run of consecutive i with a_i = 1, in 0
to N. A run that reaches i = N - 1 continues at i = 0. When every a_i is 1 the
run is N and ``NO_UNIQUE`` is set. The run bounds how many frame pairs head
identification may wait. ``NO_UNIQUE`` flags the table but does not reject the
commit.

Example: N = 4 with shifts 0, 10, 20, 30 at L = 255 gives the differences 10,
10, 10 and 225. The slip map holds entry 10 with hit, ambiguous and index 1,
and entry 225 with hit and index 0. The ambiguous flags are 1, 1, 1, 0, so
``AMB_RUN`` is 3 and ``NO_UNIQUE`` is clear.

Read ports
----------

The three read ports answer from RAM, ``TBL_RD_LAT`` (1) cycle after the
request. A request is presented in cycle t and its answer is on the response
in cycle t + 1, for any index and in every cycle, without a handshake.
``tbl_acq`` and ``tbl_pnr`` (``hfs_tbl_rd_t`` to ``hfs_tbl_rsp_t``) return
active entry ``index`` as ``state`` and s_index as ``shift``. ``slip``
(``hfs_slip_rd_t`` to ``hfs_slip_rsp_t``) returns slip[``diff``]. All its
fields read as 0 when ``TABLES_VALID`` was 0 or ``diff`` was L or more in the
request cycle, and ``index`` reads as 0 whenever ``hit`` is 0.
``TABLES_VALID`` is cleared on the copy of a mode commit and set in DONE.

The table ports read 0 until the first mode commit after reset has reached
DONE. During a later mode commit they are not defined from the copy until
``TABLES_VALID`` is set again, because the rebuild writes the reader tables
through the same RAM port.

Each reader RAM keeps its last word on its output while its enable is low, so
we enable a read only when the answer can differ from that word. From the
first DONE after reset on, a phase table is read in a cycle in which the
refill does not write it and either the index differs from the one of its last
read or the refill has written the RAM since that read. The slip indices are
read only while ``TABLES_VALID`` is set, only for a difference whose ``hit``
bit is set (a miss answers 0 anyway), and under the same rule. A consumer
therefore sees the same answers as a read in every cycle would give, while a
held index costs no read. For example, ``hfs_pnr`` presents two indices per
job, which makes two reads of its table, and an index held through a mode
commit is read once more in the cycle after the last refill write.

The ``regs_table_enables`` test drives the three ports from consumer models
that present an index, hold it, and take the answer of a request in the next
cycle. About one cycle in four carries a request and half of the requests
repeat the held index. A second mode commit finds every port on an index it
has already read. The test requires that every read falls in a request cycle,
that the number of reads equals the number of requests whose answer differs
from the held word, and that the answer of every cycle after a cycle with
``TABLES_VALID`` set matches the table in force, which the testbench computes
from the staged shifts with its own generator model.

======== ========= ============== ===== ==========================
port     requests  reads needed   reads reads with enable tied high
======== ========= ============== ===== ==========================
acq      2,001     852            852   8,489
pnr      2,028     870            870   8,489
slip     2,029     315            315   8,994
======== ========= ============== ===== ==========================

The figures come from ``make test-regs_table_enables`` over 9,000 cycles. The
last column is the same testbench run against a copy of the block with every
reader enable tied high, which fails the test.

Storage
-------

The tables sit in RAMs behind the wrappers, which place a macro where an
array holds more than 4,096 bits.

================ =========== ============= =========================================
RAM              wrapper     words x bits  content
================ =========== ============= =========================================
bank RAM         1r1w        256 x 27      entry k of both banks and shift s_k
reverse map      sp          512 x 9       step of every generator state
acq table        sp          256 x 18      active entry and shift for ``tbl_acq``
pnr table        sp          256 x 18      active entry and shift for ``tbl_pnr``
slip indices     sp          512 x 8       ``index`` of every difference
================ =========== ============= =========================================

The slip indices hold exactly 4,096 bits, so the wrapper builds them from
flops. The ``hit`` and ``ambiguous`` bits of the slip map stay in flops as
well, because the copy of a mode commit clears all of them at once. After
synthesis ``hfs_regs`` takes 11,857 um2 with a worst setup slack of 474.4 ps
at the slow corner (``make synth-hfs_regs``). The same arrangement took
19,044 um2 with every table in flops, measured before the read enables of the
reader tables and the margin bound were added. Beside the bank RAM each
bank keeps two flops per entry (entry nonzero, bit 8 set). The static entry
check reads these flags, so CHECK still takes one cycle, and an entry whose
nonzero flag is clear reads as 0 on APB and in ENTRIES. The RAMs are not
reset, and the flags make both banks read as 0 after reset until they are
written.

The ENTRIES step is a three-stage pipeline: the bank RAM read of entry c,
the reverse-map read at e_c, and the writes of the refill, the two reader
tables and the slip map. The read of entry 0 is issued in the PENDING cycle
that applies the commit, so ENTRIES keeps its 257 cycles. RUNS reads the
shifts back from the bank RAM with the first read issued in WRAP.

An APB access to a staging or active entry reads the bank RAM in its setup
cycle, and a staging write then writes the whole word back in the access
cycle with its other half and shift unchanged. The setup-cycle read has
priority over the sequencer, which then issues its own read one cycle later.
Each such read while a mode commit is in ENTRIES, WRAP or RUNS, or in the
PENDING cycle that applies it, lengthens BUSY by one cycle. The BUSY times given above
hold when software does not read the table pages during the commit. The
``regs_table_reads`` test commits a four-entry table at degree 8 and reads
the active page 20 times in the walk, which leaves BUSY at 521 cycles, and
10 times in ENTRIES, which makes it 531. It then commits a 64-entry table and
reads the active page 10 times in RUNS, which makes BUSY 591 instead of 581.

Reset
-----

A core reset returns every register to the reset value given in
``sw/regmap.yaml``, whatever the block was doing. This includes a commit cut
off in its walk, and the table pages, which read as 0 through the nonzero
flags although the RAMs keep their words. The ``regs_reset`` test reads the
whole map after a first reset, after traffic that changed every writable
field, counters, interrupt flags and the move log, after a finished mode
commit, and after a reset in the walk of a commit. Its expected values are
taken from the table that ``sw/gen_regs.py --table`` writes from the
description.

Test vectors
------------

The ``regs_tables`` test programs a series of commit cases while unlocked and
writes three files in its run directory. Every case programs degree, taps,
base, ambles, margin, phase count and the staging entries, then commits.

``commits.txt`` has one record per case:

=========== =============================================================
field       meaning
=========== =============================================================
case        case number, from 0
degree      ``acq.mode.degree``
taps        ``acq.pn_taps``
base        ``acq.pn_base``
count       ``acq.phase_count``
pre         ``acq.mode.pre_len``
post        ``acq.mode.post_len``
margin      ``acq.margin``
rejected    ``COMMIT_STATUS.REJECTED`` after the commit
err_length  ``COMMIT_STATUS.ERR_LENGTH``
err_poly    ``COMMIT_STATUS.ERR_POLY``
err_entry   ``COMMIT_STATUS.ERR_ENTRY``
err_count   ``COMMIT_STATUS.ERR_COUNT``
no_unique   ``TABLE_STATUS.NO_UNIQUE`` (-1 when rejected)
amb_run     ``TABLE_STATUS.AMB_RUN`` (-1 when rejected)
=========== =============================================================

``entries.txt`` has one record per programmed entry of every case, k from 0
to min(count, 256) - 1 (``case index state shift``), where ``state`` is the staged entry and
``shift`` is the value read on ``tbl_acq`` after the commit, or -1 when the
case was rejected. ``slip.txt`` has one record per difference d in 0 to L - 1
of every accepted case (``case diff hit ambiguous index``), read on the
``slip`` port. A rejected case leaves the tables of the last accepted case in
force, and the next case starts from them.
