# Long-echo scan with the correlator on generated frames
comma := ,
ECHO_SOURCES := rtl/hfs_pkg.sv rtl/hfs_chest_pkg.sv \
  rtl/hfs_lfsr.sv rtl/hfs_chipgen.sv rtl/hfs_ram_sp.sv \
  rtl/hfs_ram_1r1w.sv rtl/hfs_corr_lanes.sv rtl/hfs_corr.sv rtl/hfs_acq_metric.sv \
  rtl/hfs_acq_echo_rank.sv rtl/hfs_acq_echo.sv rtl/hfs_chest_topn.sv rtl/hfs_chest_floor.sv \
  rtl/hfs_chest_phasor.sv rtl/hfs_chest_resid.sv rtl/hfs_chest_scale.sv rtl/hfs_chest_far.sv \
  rtl/hfs_chest_fit.sv rtl/hfs_chest_send.sv rtl/hfs_chest_slots.sv rtl/hfs_chest_walk.sv \
  rtl/hfs_chest_pulse_rom.sv \
  rtl/hfs_chest_gain.sv rtl/hfs_chest_gain_rom.sv rtl/hfs_chest_sweep.sv rtl/hfs_chest_align.sv \
  rtl/hfs_chest_average.sv rtl/hfs_chest_select.sv rtl/hfs_chest_emit.sv \
  rtl/hfs_chest_lane.sv rtl/hfs_chest_drift.sv rtl/hfs_chest.sv dv/echo/tb_echo.sv
ECHO_TOOLS := $(BUILD)/model/hfs_gen $(BUILD)/model/hfs_check
ECHO_GEN_COMMON := --rate sym --phases const --phase-count 1 --lead 1234 --snr 25

# Generator run for test $(1) with options $(2)
echo_gen = mkdir -p $(BUILD)/$(1)/gen && $(BUILD)/model/hfs_gen --out $(BUILD)/$(1)/gen \
  $(ECHO_GEN_COMMON) $(2)

echo_checks = $(BUILD)/model/hfs_check corr $(BUILD)/$(1) && $(BUILD)/model/hfs_check echo $(BUILD)/$(1) && \
  $(BUILD)/model/hfs_check chest $(BUILD)/$(1)

$(eval $(call hfs_sim_test,echo_fh420_250,tb_echo,$(ECHO_SOURCES),,\
  +expect_far=250 +expect_span=1 +expect_noise=1,\
  $(call echo_gen,echo_fh420_250,--taps 29 --frames 8 --seed 61 --paths 0:0:0$(comma)250:-6:40),\
  $(call echo_checks,echo_fh420_250),$(ECHO_TOOLS)))

$(eval $(call hfs_sim_test,echo_fh420_400,tb_echo,$(ECHO_SOURCES),,\
  +expect_far=400 +expect_span=1,\
  $(call echo_gen,echo_fh420_400,--taps 29 --frames 8 --seed 62 --paths 0:0:0$(comma)400:-6:-70),\
  $(call echo_checks,echo_fh420_400),$(ECHO_TOOLS)))

$(eval $(call hfs_sim_test,echo_fh945_800,tb_echo,$(ECHO_SOURCES),+define+ECHO_TWO_ANTENNAS,\
  +expect_far=800 +expect_span=1 +expect_noise=1,\
  $(call echo_gen,echo_fh945_800,--head 945 --taps 17 --frames 9 --seed 63 --antennas 2 \
    --paths 0:0:0$(comma)800:-6:120),\
  $(call echo_checks,echo_fh945_800),$(ECHO_TOOLS)))

$(eval $(call hfs_sim_test,echo_fh420_beyond,tb_echo,$(ECHO_SOURCES),,\
  +expect_long=1,\
  $(call echo_gen,echo_fh420_beyond,--taps 29 --frames 4 --seed 64 --paths 0:0:0$(comma)450:-6:10),\
  $(call echo_checks,echo_fh420_beyond),$(ECHO_TOOLS)))

$(eval $(call hfs_sim_test,echo_fh420_clean,tb_echo,$(ECHO_SOURCES),,+expect_noise=1,\
  $(call echo_gen,echo_fh420_clean,--taps 29 --frames 4 --seed 65 --paths 0:0:0$(comma)100:-6:0),\
  $(call echo_checks,echo_fh420_clean),$(ECHO_TOOLS)))

# The scan switched off after two complete scans: results clear and no request follows
$(eval $(call hfs_sim_test,echo_fh945_off,tb_echo,$(ECHO_SOURCES),+define+ECHO_TWO_ANTENNAS,\
  +disable_at=5,\
  $(call echo_gen,echo_fh945_off,--head 945 --taps 17 --frames 7 --seed 66 --antennas 2 \
    --paths 0:0:0$(comma)700:-6:30),\
  $(call echo_checks,echo_fh945_off),$(ECHO_TOOLS)))

# A pre-echo and an echo inside G that lie more than G apart: long echo, and the echo keeps its delay
$(eval $(call hfs_sim_test,echo_fh420_spread,tb_echo,$(ECHO_SOURCES),,\
  +expect_far=410 +expect_span=1 +expect_long=1 +main_path=1 +far_path=2,\
  $(call echo_gen,echo_fh420_spread,--taps 29 --frames 8 --seed 68 \
    --paths -15:-3:50$(comma)0:0:0$(comma)410:-6:-40),\
  $(call echo_checks,echo_fh420_spread),$(ECHO_TOOLS)))

# Just past the clean span and inside L - m: the near rank holds the path
$(eval $(call hfs_sim_test,echo_fh420_span,tb_echo,$(ECHO_SOURCES),,\
  +expect_span=1 +expect_noise=1,\
  $(call echo_gen,echo_fh420_span,--taps 29 --frames 4 --seed 67 --paths 0:0:0$(comma)170:-6:-20),\
  $(call echo_checks,echo_fh420_span),$(ECHO_TOOLS)))

# Past the far rank at L = 255: only the third rank sees the echo, so it is a long echo
$(eval $(call hfs_sim_test,echo_fh420_500,tb_echo,$(ECHO_SOURCES),,\
  +expect_long=1,\
  $(call echo_gen,echo_fh420_500,--taps 29 --frames 4 --seed 69 --paths 0:0:0$(comma)500:-6:25),\
  $(call echo_checks,echo_fh420_500),$(ECHO_TOOLS)))

# A strong echo past the far rank: its pre-amble passes in the far rank too, and only the long
# echo may be published
$(eval $(call hfs_sim_test,echo_fh420_strong,tb_echo,$(ECHO_SOURCES),,\
  +expect_long=1,\
  $(call echo_gen,echo_fh420_strong,--taps 29 --frames 4 --seed 70 --paths 0:0:0$(comma)500:3:25),\
  $(call echo_checks,echo_fh420_strong),$(ECHO_TOOLS)))

# Twenty-four frames: the far slot is measured on more than fifteen heads, so its count holds
# at 15 and the average keeps its shift of 4
$(eval $(call hfs_sim_test,echo_fh420_many,tb_echo,$(ECHO_SOURCES),,\
  +expect_far=250 +expect_span=1 +expect_noise=1,\
  $(call echo_gen,echo_fh420_many,--taps 29 --frames 24 --seed 61 --paths 0:0:0$(comma)250:-6:40),\
  $(call echo_checks,echo_fh420_many),$(ECHO_TOOLS)))

# Three echoes between L - m and G: the scan publishes three far paths, each measured on every
# scanned head, and the estimate sends three far taps per head
$(eval $(call hfs_sim_test,echo_fh420_three,tb_echo,$(ECHO_SOURCES),,\
  +expect_far=250 +expect_span=1,\
  $(call echo_gen,echo_fh420_three,--taps 29 --frames 8 --seed 71 \
    --paths 0:0:0$(comma)250:-6:40$(comma)320:-8:-30$(comma)400:-10:70),\
  $(call echo_checks,echo_fh420_three),$(ECHO_TOOLS)))

# A strong echo past G with the main-path level at twice the head's power and a path threshold
# of 255: the main path fails on every scan, so the first path the scan finds is the echo in
# the third rank, and it alone is no long echo
$(eval $(call hfs_sim_test,echo_fh420_third_first,tb_echo,$(ECHO_SOURCES),,\
  +level_scale=2 +path_thr=255,\
  $(call echo_gen,echo_fh420_third_first,--taps 29 --frames 4 --seed 70 --paths 0:0:0$(comma)500:3:25),\
  $(call echo_checks,echo_fh420_third_first),$(ECHO_TOOLS)))

# An echo 0.35 symbol past a lag: its pulse spreads over the neighbouring lags, and the far taps
# must follow the whole pulse (the published lag alone leaves a third of its power out). Only lag
# 300 passes the scan's path test, so the neighbours come from the far slot alone.
$(eval $(call hfs_sim_test,echo_fh420_frac,tb_echo,$(ECHO_SOURCES),,\
  +expect_far=300 +expect_span=1 +far_fraction=0.35,\
  $(call echo_gen,echo_fh420_frac,--taps 29 --frames 9 --seed 72 --paths 0:0:0$(comma)300.35:-6:40),\
  $(call echo_checks,echo_fh420_frac),$(ECHO_TOOLS)))

# An echo 0.2 symbol past a lag: the centre lag and its two neighbours leave 3.8% of the pulse
# out (14.2 dB at best), while a pulse fit over the block leaves only the tails past six lags
# (0.42%, 23.8 dB), so the far taps must come within 18 dB of the echo's pulse
$(eval $(call hfs_sim_test,echo_fh420_frac_tails,tb_echo,$(ECHO_SOURCES),,\
  +expect_far=300 +expect_span=1 +far_fraction=0.2 +far_pulse_db=18,\
  $(call echo_gen,echo_fh420_frac_tails,--taps 29 --frames 9 --seed 73 --paths 0:0:0$(comma)300.2:-6:40),\
  $(call echo_checks,echo_fh420_frac_tails),$(ECHO_TOOLS)))

# An echo halfway between two lags stands about 3.9 dB below its power on each of them, under
# the path threshold at -6 dB. The lag pair must still find it on every complete scan, at one
# of its two lags, and the far taps must follow its whole pulse.
$(eval $(call hfs_sim_test,echo_fh420_half,tb_echo,$(ECHO_SOURCES),,\
  +expect_far=300 +far_true=300.5 +expect_span=1 +far_fraction=0.5 +far_pulse_db=18,\
  $(call echo_gen,echo_fh420_half,--taps 29 --frames 9 --seed 74 --paths 0:0:0$(comma)300.5:-6:40),\
  $(call echo_checks,echo_fh420_half),$(ECHO_TOOLS)))
