# Acquisition controller: rotating heads, false lock and mode commits
comma := ,
ACQ_SOURCES := rtl/hfs_pkg.sv rtl/hfs_lfsr.sv rtl/hfs_ram_sp.sv rtl/hfs_ram_1r1w.sv \
  rtl/hfs_cordic.sv rtl/hfs_corr_lanes.sv rtl/hfs_corr.sv rtl/hfs_acq_metric.sv \
  rtl/hfs_acq_peak.sv rtl/hfs_acq_ident.sv rtl/hfs_acq_echo.sv rtl/hfs_acq.sv \
  rtl/hfs_acq_issue.sv rtl/hfs_acq_lock.sv rtl/hfs_acq_search.sv \
  rtl/hfs_trk.sv dv/acq/tb_acq.sv
ACQ_TOOLS := $(BUILD)/model/hfs_gen $(BUILD)/model/hfs_check
ACQ_GEN_COMMON := --rate sym --lead 1234 --taps 29 --snr 20 --sco 50

# Generator run for test $(1) with options $(2)
acq_gen = mkdir -p $(BUILD)/$(1)/gen && $(BUILD)/model/hfs_gen --out $(BUILD)/$(1)/gen \
  $(ACQ_GEN_COMMON) $(2)

acq_checks = $(BUILD)/model/hfs_check corr $(BUILD)/$(1) && $(BUILD)/model/hfs_check acq $(BUILD)/$(1)

$(eval $(call hfs_sim_test,acq_rotate,tb_acq,$(ACQ_SOURCES),,+mode=rotate +frames=20 +alias_heads=2,\
  $(call acq_gen,acq_rotate,--frames 21 --seed 51 --cfo 200000 --phases rotate --phase-count 8),\
  $(call acq_checks,acq_rotate),$(ACQ_TOOLS)))

$(eval $(call hfs_sim_test,acq_ambiguous,tb_acq,$(ACQ_SOURCES),,\
  +mode=ambiguous +frames=20 +ident_retries=4 +search_timeout=8 +alias_heads=2,\
  $(call acq_gen,acq_ambiguous,--frames 21 --seed 52 --cfo 100000 \
    --phase-file dv/tests/cases/acq_phases_fh420_amb4.txt),\
  $(call acq_checks,acq_ambiguous),$(ACQ_TOOLS)))

$(eval $(call hfs_sim_test,acq_ident_fail,tb_acq,$(ACQ_SOURCES),,\
  +mode=ident_fail +frames=24 +ident_retries=1 +search_timeout=8 +alias_heads=2,\
  $(call acq_gen,acq_ident_fail,--frames 25 --seed 53 --cfo 100000 \
    --phase-file dv/tests/cases/acq_phases_fh420_amb8.txt),\
  $(call acq_checks,acq_ident_fail),$(ACQ_TOOLS)))

# At 0 dB with the alias resolution off the first lock sits a multiple of 1,800 Hz off, and
# only the MER rule brings the acquisition back to the coarse stages. Seed 44 is one whose
# second coarse estimate lands inside the fine range, so the relock is on the right frequency.
$(eval $(call hfs_sim_test,acq_false_lock,tb_acq,$(ACQ_SOURCES),,\
  +mode=false_lock +frames=40 +alias_heads=0 +mer_frames=3,\
  $(call acq_gen,acq_false_lock,--frames 41 --seed 44 --snr 0 --cfo 200000 --phases const),\
  $(call acq_checks,acq_false_lock),$(ACQ_TOOLS)))

$(eval $(call hfs_sim_test,acq_mode_commit,tb_acq,$(ACQ_SOURCES),,\
  +mode=mode_commit +frames=20 +commit_at=50000 +alias_heads=2,\
  $(call acq_gen,acq_mode_commit,--frames 21 --seed 54 --cfo 50000 --phases rotate --phase-count 8),\
  $(call acq_checks,acq_mode_commit),$(ACQ_TOOLS)))
