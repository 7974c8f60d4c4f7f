Software sees hornfels-demod through one APB4 slave, ``hfs_regs``, in the core
clock domain. It holds the configuration twice. Writes land in the shadow set,
and the active set, which drives every unit, changes only when software
commits. The phase table works the same way with a staging bank and an active
bank. Status, counters, the boundary-move log, a CIR snapshot and the
interrupt flags complete the map. The register header ``sw/hfs_regs.h`` and the
tables below come from one description, ``sw/regmap.yaml``.

Ports
-----

=============================== ======= ==============================================================
port                            dir     meaning
=============================== ======= ==============================================================
``clk``, ``rst_n``              in      core clock, asynchronous active-low reset
``paddr`` (16 bits)             in      APB4 byte address
``psel``, ``penable``           in      APB4 transfer control
``pwrite``, ``pwdata``          in      write flag and 32-bit write data
``pstrb`` (4 bits)              in      byte strobes of a write
``pprot`` (3 bits)              in      ignored
``prdata``, ``pready``          out     read data and transfer completion
``pslverr``                     out     transfer refused
``irq``                         out     level interrupt, active high
``cfg``                         out     active set (``hfs_regset_t``)
``cfg_commit``                  out     one-cycle pulse, first cycle of a new active set
``mode_commit``                 out     one-cycle pulse with ``cfg_commit`` when the head mode changed
``frame_valid``, ``frame``      in      frame event of ``hfs_acq`` (the boundary)
``fe_status``                   in      ``hfs_fe_status_t`` per antenna
``acq_status``                  in      ``hfs_acq_status_t``
``trk_status``                  in      ``hfs_trk_status_t``
``mer``                         in      MER estimate of the last frame
``events``                      in      ``hfs_event_t`` one-cycle pulses
``tap_valid``, ``tap``          in      CIR tap beats of ``hfs_chest``
``tbl_acq_rd``, ``tbl_acq_rsp`` in, out phase-table read port of ``hfs_acq``
``tbl_pnr_rd``, ``tbl_pnr_rsp`` in, out phase-table read port of ``hfs_pnr``
``slip_rd``, ``slip_rsp``       in, out slip-map read port of ``hfs_acq``
=============================== ======= ==============================================================

The three table ports answer ``TBL_RD_LAT`` (1) cycle after the request,
every cycle and without a handshake. Their contents and timing are described
in the register block section of the specification.

Bus transfers
-------------

Every transfer takes exactly one wait state: PREADY is low in the first cycle
of the access phase and high in the second. The register is read, written and
checked in that first cycle, so a read returns the value the register had in
it and a write is visible from the next cycle on. Read data and PSLVERR are
driven from flops in the completing cycle.

A write changes only the bytes whose PSTRB bit is set. For a write-one-to-clear
or write-one-to-request bit this means that the 1 acts only when its byte is
strobed. A write with no strobe set is a legal transfer that changes no field,
although a write to a staging entry still marks the staging bank as written.
PPROT is ignored, and so is PSTRB on reads.

A transfer answers PSLVERR in these cases, and then has no effect and returns
zero read data:

* the address is not in the map, including any address that is not word
  aligned,
* a write to a register that has no writable field,
* a write to a frozen register (the configuration registers, the staging bank
  and ``COMMIT``) while ``COMMIT_STATUS.BUSY`` is set,
* a write that would set a bounded field above its bound (``ACQ_PHASE.MARGIN``
  above 54), with the bytes that the write does not strobe taken from the
  register.

Bits of a register that belong to no field read as zero and ignore writes.
While ``rst_n`` is low PREADY stays low, so no transfer completes in reset. A
transfer whose access phase is open when reset ends is treated as new and
completes one wait state later, or two for a staging or active entry,
because that word is fetched from RAM first.

Configuration and commit
------------------------

Configuration registers read back the shadow set, never the active one. To
change the configuration, software writes the shadow set and, where the head
mode changes, the staging bank, then writes 1 to ``COMMIT.REQUEST``. From the
next cycle ``BUSY`` is set and the shadow set, the staging bank and ``COMMIT``
are frozen. The commit is checked and, when it changes the head mode, the
generator polynomial is walked through its period. It then takes effect at
the next frame boundary (``frame_valid``) while ``acq_status.state`` is
``HFS_ACQ_LOCKED``, or at once while it is not. A boundary that arrives while
the commit is still being checked (up to 513 cycles after the request) is not
used, and the commit then waits for the following one. Software waits for
``BUSY`` to clear, or for ``COMMIT_DONE`` or ``CONFIG_ERROR``, before it
writes again.

The active set is copied on the clock edge that ends the boundary cycle, so
``cfg`` changes in the cycle after ``frame_valid``, together with the
``cfg_commit`` pulse. The head that raised the event keeps the old set, and
the next head is the first with the new one. The head mode is the generator
degree, taps and base state, the amble lengths, the phase count and the phase
table. When any of it changes, ``mode_commit`` pulses with ``cfg_commit``, and
``hfs_acq`` discards the frames in flight and restarts the code search.

A commit is rejected when the degree or the amble lengths are out of range,
the phase count is out of range, the base state or a table entry is not a
state of the generator, or the polynomial is not primitive. The exact rules
and the cycle counts are in the register block section of the specification.
A rejected commit changes nothing in the active set or the tables, sets
``REJECTED`` with its cause bits and raises ``CONFIG_ERROR``. The staging bank
keeps its contents and ``STAGING_DIRTY`` stays set, so software can correct
the entry and commit again.

For example, to move from FH420 to FH945 while locked:

1. wait for ``BUSY`` to be clear,
2. write ``ACQ_MODE`` (degree 9, pre-amble 217, post-amble 217), ``ACQ_PN``,
   ``ACQ_PHASE`` and the staging entries,
3. write 1 to ``COMMIT.REQUEST``,
4. wait for ``COMMIT_DONE`` (the walk runs before the boundary, and the
   tables are rebuilt within 515 cycles after it), or for ``CONFIG_ERROR``.

After reset both sets hold the reset values below, the derived tables are not
valid (``TABLES_VALID`` is 0) and both banks are zero. Software must program a
primitive polynomial, a base state and a table and commit them before the
receiver can acquire.

Phase-table banks
-----------------

``PHASE_STAGE`` is the staging bank and reads back what software wrote.
``PHASE_ACTIVE`` is the bank in force and is read only. An accepted commit
swaps the banks only when the staging bank was written since the last accepted
commit (``STAGING_DIRTY``). Other commits leave the table alone, so a later
commit of an unrelated register never brings back an old table. After a swap
the new staging bank is refilled from the active one, entry by entry, while
``BUSY`` is still set. Software therefore always edits a copy of the table in
force, and an entry it writes after ``BUSY`` clears is never overwritten.
``ACTIVE_BANK`` shows which physical bank is active and is meant for
debugging only.

Status, counters and log
------------------------

The status registers show their inputs live. The 40-bit peak and window
energy are split over two words. A read of the low word captures bits 39 to 32
into the high word in the same cycle, so reading the low word first gives a
consistent pair. ``FE_GAIN`` and ``FE_LEVEL`` of an antenna that the build does
not have read as zero.

``FRAME_COUNT`` counts delivered frames in 32 bits and wraps. The drop, flush,
loss, deadline, overflow, false-lock, identification, mode-discard and
lost-report counters are 16 bits wide and saturate at 65535.
Writing 1 to a bit of ``COUNTER_CLEAR`` clears its counter.

The boundary-move log holds the last eight frame events whose ``move`` field
was early or late. A read of ``MOVE_LOG`` returns the oldest entry with
``VALID`` set and removes it, and a read of the empty log returns zero.
``MOVE_LEVEL`` gives the number of entries. When a move arrives at a full log
without a read in the same cycle, the oldest entry is dropped and
``MOVE_LOST`` is raised.

CIR snapshot
------------

Writing 1 to ``SNAP_CTRL.REQUEST`` arms the snapshot (``ARMED``) for the
antenna written to ``SNAP_CTRL.ANTENNA`` in the same transfer. The next frame event picks the head, whose
frame index appears in ``SNAP_STATUS.FRAME`` (``CAPTURING``). The block then
keeps the tap beats of that frame and antenna in arrival order, up to the
build's tap count, until the beat with ``last``. ``DONE`` is set and
``SNAP_DONE`` raised. Tap beats of other heads or antennas are ignored.
``SNAP_POS``, ``SNAP_RE`` and ``SNAP_IM`` entry i read tap i, and entries at
or above ``COUNT`` read as zero. A head whose taps never arrive leaves the
snapshot in ``CAPTURING`` until the next request.

Interrupts
----------

Each ``IRQ_STATUS`` flag is set by its event and stays set until software
writes 1 to it. ``irq`` is the OR of the flags whose ``IRQ_ENABLE`` bit is set.
It is driven from a flop and follows the flags and enables with one cycle of
delay.

Requests that meet
------------------

===================================================== =============================================
case                                                  outcome
===================================================== =============================================
staging or configuration write after a commit request refused with PSLVERR until ``BUSY`` clears
staging write while the refill runs                   refused with PSLVERR, the refilled value stays
commit request while ``BUSY``                         refused with PSLVERR, no second commit
frame boundary in the request cycle or during the     not used, the commit waits for the next
checks and the walk                                   boundary
lock lost while a commit waits for its boundary       the commit takes effect at once
W1C of a flag and a new event of it in one cycle      the flag stays set
counter clear and a counted event in one cycle        the counter reads 1
event with both a counter and an ``IRQ_STATUS`` flag  the counter and its flag take the event in
                                                      the same cycle
snapshot request and a frame event in one cycle       the event is not used, the next one picks
                                                       the head
snapshot request while capturing                      the capture is abandoned and re-armed,
                                                       ``DONE`` and ``COUNT`` cleared
``MOVE_LOG`` read and a new move in one cycle         the read returns the oldest entry (zero when
                                                       empty) and the move is kept, nothing is lost
reset during a commit                                 every register, both banks and the sequencer
                                                       return to reset, no partial commit remains
read of ``PHASE_STAGE`` or ``PHASE_ACTIVE`` while the  the read takes the table RAM and the refill
refill runs                                           waits one cycle; ``PHASE_ACTIVE`` reads the
                                                       table in force, ``PHASE_STAGE`` an entry's
                                                       refilled value once the refill has passed
                                                       it and the value from before the swap until
                                                       then
``SNAP_CTRL.ANTENNA`` set to 1 on the small build     no tap beat of antenna 1 arrives, so the
                                                       snapshot stays in ``CAPTURING`` until the
                                                       next request
===================================================== =============================================
