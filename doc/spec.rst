hornfels-demod unit specification
=================================

The receiver is a chain of units in the core domain fed by one front end per
antenna in the ADC domain. Samples flow from ``hfs_fe`` through the FIFOs into
``hfs_rsmp``, which delivers a symbol stream to the correlator and the frame
stores. ``hfs_acq`` and ``hfs_trk`` find and hold the frame timing and the
carrier, ``hfs_chest`` turns each head into a sparse channel estimate, and
``hfs_sched`` runs PN removal, the two FFTs and the equalizer on each stored
frame before the carriers leave on the output stream.

Each unit's section gives its operation and its arithmetic to the bit, so that
the C reference model can be written from it alone.

.. toctree::
   :maxdepth: 1

   spec/conventions
   spec/leaves
   spec/fe
   spec/rsmp
   spec/corr
   spec/acq
   spec/trk
   spec/chest
   spec/pnr
   spec/fft
   spec/eq
   spec/sched
   spec/regs
   spec/budgets
   spec/model
   spec/verification
   spec/top_large
   spec/formal
