# Correlator, acquisition and tracking on generated frames. Every tracking update is checked
# against the model over DPI as it leaves the unit, and the correlator and acquisition checkers
# read the recorded vectors after the run.
comma := ,
TRK_SOURCES := rtl/hfs_trk_pkg.sv rtl/hfs_trk_intake.sv rtl/hfs_trk_carrier.sv \
  rtl/hfs_trk_timing.sv rtl/hfs_trk_engine.sv rtl/hfs_trk.sv
SYNC_SOURCES := rtl/hfs_pkg.sv rtl/hfs_lfsr.sv rtl/hfs_ram_sp.sv rtl/hfs_ram_1r1w.sv \
  rtl/hfs_cordic.sv rtl/hfs_corr_lanes.sv rtl/hfs_corr.sv rtl/hfs_acq_metric.sv \
  rtl/hfs_acq_peak.sv rtl/hfs_acq_ident.sv rtl/hfs_acq_echo_rank.sv rtl/hfs_acq_echo.sv \
  rtl/hfs_acq.sv rtl/hfs_acq_alias.sv rtl/hfs_acq_issue.sv rtl/hfs_acq_lock.sv \
  rtl/hfs_acq_search.sv $(TRK_SOURCES) dv/sync/hfs_trk_model_pkg.sv dv/sync/tb_sync.sv $(HFS_DPI)
SYNC_GEN_COMMON := --rate sym --phases const --phase-count 1 --lead 1234
SYNC_GEN_BASE := $(SYNC_GEN_COMMON) --taps 29
SYNC_TOOLS := $(BUILD)/model/hfs_gen $(BUILD)/model/hfs_check

# Generator run for test $(1) with options $(2)
sync_gen = mkdir -p $(BUILD)/$(1)/gen && $(BUILD)/model/hfs_gen --out $(BUILD)/$(1)/gen \
  $(SYNC_GEN_BASE) $(2)

# The correlator and acquisition checkers on the vectors of test $(1)
sync_checks = $(BUILD)/model/hfs_check corr $(BUILD)/$(1) && $(BUILD)/model/hfs_check acq $(BUILD)/$(1)

$(eval $(call hfs_sim_test,corr_vectors,tb_sync,$(SYNC_SOURCES),,+mode=acquire +frames=12,\
  $(call sync_gen,corr_vectors,--frames 13 --seed 21 --snr 20 --cfo 0 --sco 50),\
  $(BUILD)/model/hfs_check corr $(BUILD)/corr_vectors,$(SYNC_TOOLS)))

$(eval $(call hfs_sim_test,corr_vectors_two,tb_sync,$(SYNC_SOURCES),+define+SYNC_TWO_ANTENNAS,\
  +mode=acquire +frames=12,\
  $(call sync_gen,corr_vectors_two,--frames 13 --seed 31 --snr 20 --cfo 20000 --sco 50 --antennas 2),\
  $(BUILD)/model/hfs_check corr $(BUILD)/corr_vectors_two,$(SYNC_TOOLS)))

$(eval $(call hfs_sim_test,acq_cfo0,tb_sync,$(SYNC_SOURCES),,+mode=acquire +frames=14,\
  $(call sync_gen,acq_cfo0,--frames 15 --seed 22 --snr 20 --cfo 0 --sco 50),\
  $(call sync_checks,acq_cfo0),$(SYNC_TOOLS)))

$(eval $(call hfs_sim_test,acq_cfo200k,tb_sync,$(SYNC_SOURCES),,+mode=acquire +frames=14,\
  $(call sync_gen,acq_cfo200k,--frames 15 --seed 23 --snr 20 --cfo 200000 --sco 50),\
  $(call sync_checks,acq_cfo200k),$(SYNC_TOOLS)))

$(eval $(call hfs_sim_test,acq_fh945,tb_sync,$(SYNC_SOURCES),,+mode=acquire +frames=18,\
  mkdir -p $(BUILD)/acq_fh945/gen && $(BUILD)/model/hfs_gen --out $(BUILD)/acq_fh945/gen \
    $(SYNC_GEN_COMMON) --head 945 --taps 17 --frames 19 --seed 32 --snr 20 --cfo 100000 --sco 50,\
  $(call sync_checks,acq_fh945),$(SYNC_TOOLS)))

$(eval $(call hfs_sim_test,acq_timeout,tb_sync,$(SYNC_SOURCES),,+mode=timeout +frames=16 +taps=43,\
  $(call sync_gen,acq_timeout,--frames 17 --seed 24 --snr 20 --cfo 30000),\
  $(call sync_checks,acq_timeout),$(SYNC_TOOLS)))

$(eval $(call hfs_sim_test,acq_wrap370,tb_sync,$(SYNC_SOURCES),,+mode=wrap +frames=30,\
  $(call sync_gen,acq_wrap370,--frames 31 --seed 25 --snr 20 --cfo 370000),\
  $(call sync_checks,acq_wrap370),$(SYNC_TOOLS)))

$(eval $(call hfs_sim_test,acq_wrap385,tb_sync,$(SYNC_SOURCES),,+mode=wrap +frames=30,\
  $(call sync_gen,acq_wrap385,--frames 31 --seed 26 --snr 20 --cfo 385000),\
  $(call sync_checks,acq_wrap385),$(SYNC_TOOLS)))

$(eval $(call hfs_sim_test,acq_prepath,tb_sync,$(SYNC_SOURCES),,\
  +mode=prepath +frames=14 +bsw=120 +fsw=120,\
  $(call sync_gen,acq_prepath,--frames 15 --seed 33 --snr 20 --cfo 0 --paths 0:-6:0$(comma)100:0:0),\
  $(call sync_checks,acq_prepath),$(SYNC_TOOLS)))

$(eval $(call hfs_sim_test,acq_break,tb_sync,$(SYNC_SOURCES),,+mode=break +frames=26 +break_at=35000,\
  $(call sync_gen,acq_break,--frames 27 --seed 34 --snr 20 --cfo 50000 --sco 50),\
  $(call sync_checks,acq_break),$(SYNC_TOOLS)))

# A core reset restarts the symbol index, so the vectors of this run are not checked
$(eval $(call hfs_sim_test,acq_reset,tb_sync,$(SYNC_SOURCES),,+mode=reset +frames=26 +reset_at=35000,\
  $(call sync_gen,acq_reset,--frames 27 --seed 35 --snr 20 --cfo 50000 --sco 50),,$(SYNC_TOOLS)))

$(eval $(call hfs_sim_test,acq_fade,tb_sync,$(SYNC_SOURCES),,+mode=fade +frames=30,\
  $(call sync_gen,acq_fade,--frames 31 --seed 36 --snr 20 --cfo 20000 --doppler 100),\
  $(call sync_checks,acq_fade),$(SYNC_TOOLS)))

$(eval $(call hfs_sim_test,acq_unconfigured,tb_sync,$(SYNC_SOURCES),,+mode=unconfigured +frames=2,\
  $(call sync_gen,acq_unconfigured,--frames 3 --seed 37 --snr 20),,$(SYNC_TOOLS)))

$(eval $(call hfs_sim_test,acq_metric,tb_sync,$(SYNC_SOURCES),,+mode=metric +frames=14,\
  $(call sync_gen,acq_metric,--frames 15 --seed 27 --snr 40 --cfo 10000),\
  $(call sync_checks,acq_metric),$(SYNC_TOOLS)))

# Twenty acquisitions from reset, each on its own seed, lead and timing, in one run
SYNC_SEED_GEN = seq 0 19 | xargs -I@ mkdir -p $(BUILD)/acq_seeds/gen/s@ && seq 0 19 | xargs -I@ \
  $(BUILD)/model/hfs_gen --out $(BUILD)/acq_seeds/gen/s@ $(SYNC_GEN_BASE) --frames 13 --seed 1@ \
  --snr 20 --cfo 200000 --sco 50 --lead 3@7 --timing 0.@

$(eval $(call hfs_sim_test,acq_seeds,tb_sync,$(SYNC_SOURCES),,+mode=seeds +seeds=20,\
  $(SYNC_SEED_GEN),,$(SYNC_TOOLS)))

# At 0 dB the D=50 residual passes 900 Hz, and only the frame-rate alias correction keeps the
# fine loop from locking 1,800 Hz off
$(eval $(call hfs_sim_test,acq_alias_0db,tb_sync,$(SYNC_SOURCES),,\
  +mode=acquire +frames=18 +alias_heads=4,\
  $(call sync_gen,acq_alias_0db,--frames 19 --seed 42 --snr 0 --cfo 200000 --sco 50),\
  $(call sync_checks,acq_alias_0db),$(SYNC_TOOLS)))

$(eval $(call hfs_sim_test,trk_deadline,tb_sync,$(SYNC_SOURCES),,+mode=deadline +frames=6,\
  $(call sync_gen,trk_deadline,--frames 7 --seed 28 --snr 20 --cfo 50000),,$(SYNC_TOOLS)))

$(eval $(call hfs_sim_test,trk_dpll,tb_sync,$(SYNC_SOURCES),,+mode=dpll +frames=30,\
  $(call sync_gen,trk_dpll,--frames 31 --seed 29 --snr 20 --cfo 150),\
  $(call sync_checks,trk_dpll),$(SYNC_TOOLS)))


# Timing error detector on generated heads: S-curve, bias and noise against the formula
$(eval $(call hfs_sim_test,trk_ted,tb_ted,rtl/hfs_pkg.sv rtl/hfs_cordic.sv $(TRK_SOURCES) dv/sync/tb_ted.sv,,\
  +dir=.,dv/sync/ted_prepare.sh $(BUILD)/model $(BUILD)/trk_ted,$(BUILD)/model/hfs_check ted $(BUILD)/trk_ted,\
  $(SYNC_TOOLS)))

# Measurements back to back, behind a coarse measurement and in the same cycle, and one lost,
# with every update checked against the model over DPI as it leaves the unit
$(eval $(call hfs_sim_test,trk_hold,tb_trk,rtl/hfs_pkg.sv rtl/hfs_cordic.sv $(TRK_SOURCES) \
  dv/sync/hfs_trk_model_pkg.sv dv/sync/tb_trk.sv $(HFS_DPI),,,,,))

# Alias moves that meet a waiting drift update, one asking for an index before it and one after
# it, and drift reports that come while a move waits in the NCO or is kept back
$(eval $(call hfs_sim_test,trk_alias_wait,tb_trk_wait,rtl/hfs_pkg.sv rtl/hfs_cordic.sv \
  $(TRK_SOURCES) dv/sync/hfs_trk_model_pkg.sv dv/sync/tb_trk_wait.sv $(HFS_DPI),,,,,))

# The DPLL run with the carrier loop narrowed after four settled updates, and with a
# narrowing shift whose sum with dpll_shift (1) passes 31, so the shift clips at 31
$(eval $(call hfs_sim_test,trk_dpll_narrow,tb_sync,$(SYNC_SOURCES),,\
  +mode=dpll +frames=30 +narrow_shift=5 +narrow_after=4,\
  $(call sync_gen,trk_dpll_narrow,--frames 31 --seed 29 --snr 20 --cfo 150),\
  $(call sync_checks,trk_dpll_narrow),$(SYNC_TOOLS)))

$(eval $(call hfs_sim_test,trk_dpll_narrow_clip,tb_sync,$(SYNC_SOURCES),,\
  +mode=dpll +frames=30 +narrow_shift=31 +narrow_after=4,\
  $(call sync_gen,trk_dpll_narrow_clip,--frames 31 --seed 29 --snr 20 --cfo 150),\
  $(call sync_checks,trk_dpll_narrow_clip),$(SYNC_TOOLS)))

# The timing loop from code search to lock on heads that drift by up to 100 ppm, with search
# updates that land before or after the next head, every update checked against the model
$(eval $(call hfs_sim_test,trk_settle,tb_trk_settle,rtl/hfs_pkg.sv rtl/hfs_cordic.sv \
  $(TRK_SOURCES) dv/sync/hfs_trk_model_pkg.sv dv/sync/tb_trk_settle.sv $(HFS_DPI),,,,,))

HFS_DPI_MODELS += $(sort $(foreach test,corr_vectors corr_vectors_two trk_hold trk_alias_wait \
  trk_settle,\
  $(BUILD)/sim/$(SIM_MODEL_$(test))))
