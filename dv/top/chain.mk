# Every unit of the running chain against the model, from its own recorded traffic
CHAIN_DIRS := links corr acq trk chest pnr sched fe0 fe1
CHAIN_FE_small_chain := fe0
CHAIN_FE_large_chain := fe0 fe1
CHAIN_UNITS := rsmp corr acq trk chest pnr fft eq

# A checker that dies without a verdict still fails the test
chain_check = { $(MODEL_OUT)/hfs_check $(1) $(2) || echo 'RESULT:' 'FAIL hfs_check $(1) exited non-zero'; }

# Run on a build and check: build, run directory, generator flags, plusargs, a fifth argument
# that leaves the connection checker out, and a sixth with commands run before the checkers
chain_test = rm -rf $(addprefix $(2)/,$(CHAIN_DIRS)) && mkdir -p $(addprefix $(2)/,$(CHAIN_DIRS)) && \
  { $(call top_run_on,$(1),chain,$(2),$(3),$(4) +probe +chain) || \
    echo 'RESULT:' 'FAIL simulation exited non-zero'; }; \
  cd $(CURDIR) && $(if $(6),$(6) &&) $(foreach fe,$(CHAIN_FE_$(1)),$(call chain_check,top_fe,$(2)/$(fe)) &&) \
  $(foreach unit,$(CHAIN_UNITS),$(call chain_check,$(unit),$(2)/$(unit)) &&) \
  $(call chain_check,drift,$(2)/chest) && \
  $(call chain_check,stream,$(2)) && $(if $(5),,$(call chain_check,links,$(2)) &&) \
  { $(TOP_EVAL) stream $(2) || echo 'RESULT:' 'FAIL top_eval stream'; }

CHAIN_STIMULUS := $(TOP_AWGN) --frames 16 --seed 22 --snr 25 --cfo 100000 --sco 50
CHAIN_PLUSARGS := +test=bittrue +seed=22 +frames=7 +max_frames=16

$(eval $(call hfs_cmd_test,top_bittrue,$(call top_build_on,small_chain),\
  $(call chain_test,small_chain,$(BUILD)/top_bittrue,$(CHAIN_STIMULUS),$(CHAIN_PLUSARGS))))

$(BUILD)/results/top_bittrue.res: $(MODEL_TOOLS)

# The same run with the blind IQ correction on, so the front end's hold over the heads, recorded
# per ADC cycle, reaches the bit-true model with the frame timing of a real lock
$(eval $(call hfs_cmd_test,top_bittrue_iq,$(call top_build_on,small_chain),\
  $(call chain_test,small_chain,$(BUILD)/top_bittrue_iq,$(CHAIN_STIMULUS),$(CHAIN_PLUSARGS) +iq_enable=1)))

$(BUILD)/results/top_bittrue_iq.res: $(MODEL_TOOLS)

# Every tracking update skipped (apply offset 0) on a stimulus without offsets, with the coarse
# stages bypassed since their corrections would be skipped too, and the alias check on, so each
# locked head's tracking report skips its updates while its alias report waits behind it. The
# NCO and coarse connections then carry nothing, which the connection checker takes for a
# missing probe, so it is left out here and runs in top_bittrue.
$(eval $(call hfs_cmd_test,top_bittrue_skips,$(call top_build_on,small_chain),\
  $(call chain_test,small_chain,$(BUILD)/top_bittrue_skips,\
    $(TOP_AWGN) --frames 16 --seed 22 --snr 25,\
    +test=bittrue +seed=22 +frames=5 +max_frames=16 +trk_apply=0 +coarse_bypass +alias_first=2,\
    no_links)))

$(BUILD)/results/top_bittrue_skips.res: $(MODEL_TOOLS)

$(eval $(call hfs_cmd_test,top_bittrue_large,$(call top_build_on,large_chain),\
  $(call chain_test,large_chain,$(BUILD)/top_bittrue_large,$(CHAIN_STIMULUS),$(CHAIN_PLUSARGS))))

$(BUILD)/results/top_bittrue_large.res: $(MODEL_TOOLS)

# Rotating heads: FH945 seed 240 of top_rotating, placed as heads.mk places it. The acquisition
# checker reads the phase table from its own folder, and tb_top writes none there.
CHAIN_ROT_STIMULUS := --head 945 --phase-file $(CURDIR)/dv/tests/cases/phases_fh945_200.txt \
  --phase-first 120 --frames 14 --seed 240 --snr 20 --cfo 200000 --sco 50 --lead 3880 --timing 0.0
CHAIN_ROT_PLUSARGS := +test=rotating +seed=240 +frames=1 +max_frames=16

$(eval $(call hfs_cmd_test,top_bittrue_rotating,$(call top_build_on,small_chain),\
  $(call chain_test,small_chain,$(BUILD)/top_bittrue_rotating,$(CHAIN_ROT_STIMULUS),\
    $(CHAIN_ROT_PLUSARGS),,cp $(BUILD)/top_bittrue_rotating/gen/phases.txt \
    $(BUILD)/top_bittrue_rotating/acq/phases.txt)))

$(BUILD)/results/top_bittrue_rotating.res: $(MODEL_TOOLS)

# FH420 with a -6 dB echo at 300 symbols, past the clean span, and the long-echo scan on, so the
# true delays of the scan reach the channel estimate while every unit is compared
CHAIN_ECHO_STIMULUS := --phases const --frames 22 --seed 261 --snr 25 \
  $(shell grep -v '^\#' dv/tests/cases/channel/echo_guard_420.txt)
CHAIN_ECHO_PLUSARGS := +test=echo_guard +seed=261 +frames=8 +max_frames=22 +scan=1

$(eval $(call hfs_cmd_test,top_bittrue_echo,$(call top_build_on,small_chain),\
  $(call chain_test,small_chain,$(BUILD)/top_bittrue_echo,$(CHAIN_ECHO_STIMULUS),\
    $(CHAIN_ECHO_PLUSARGS))))

$(BUILD)/results/top_bittrue_echo.res: $(MODEL_TOOLS)

$(eval $(call hfs_cmd_test,top_bittrue_echo_large,$(call top_build_on,large_chain),\
  $(call chain_test,large_chain,$(BUILD)/top_bittrue_echo_large,$(CHAIN_ECHO_STIMULUS),\
    $(CHAIN_ECHO_PLUSARGS))))

$(BUILD)/results/top_bittrue_echo_large.res: $(MODEL_TOOLS)

# FH945 with two echoes past L - m, seed 289 of top_echo_two_far, so that both far slots reach the
# channel estimate while every unit is compared
CHAIN_TWO_FAR_STIMULUS := --phases const --frames 22 --seed 289 --snr 25 \
  $(shell grep -v '^\#' dv/tests/cases/channel/two_far_945.txt)
CHAIN_TWO_FAR_PLUSARGS := +test=echo_guard +seed=289 +frames=8 +max_frames=25 +scan=1

$(eval $(call hfs_cmd_test,top_bittrue_two_far,$(call top_build_on,small_chain),\
  $(call chain_test,small_chain,$(BUILD)/top_bittrue_two_far,$(CHAIN_TWO_FAR_STIMULUS),\
    $(CHAIN_TWO_FAR_PLUSARGS))))

$(BUILD)/results/top_bittrue_two_far.res: $(MODEL_TOOLS)

# FH420 with two -6 dB echoes past L - m, seed 290 of top_echo_two_far_strong
CHAIN_TWO_FAR_420_STIMULUS := --phases const --frames 22 --seed 290 --snr 25 \
  $(shell grep -v '^\#' dv/tests/cases/channel/two_far_strong_420.txt)
CHAIN_TWO_FAR_420_PLUSARGS := +test=echo_guard +seed=290 +frames=8 +max_frames=22 +scan=1

$(eval $(call hfs_cmd_test,top_bittrue_two_far_420,$(call top_build_on,small_chain),\
  $(call chain_test,small_chain,$(BUILD)/top_bittrue_two_far_420,$(CHAIN_TWO_FAR_420_STIMULUS),\
    $(CHAIN_TWO_FAR_420_PLUSARGS))))

$(BUILD)/results/top_bittrue_two_far_420.res: $(MODEL_TOOLS)

# The busiest shared resource of the running chain at FH945 with a -6 dB echo at 800, two antennas,
# 64 taps and the long-echo scan: busy cycles of the correlator, the FFT, the job units and every
# RAM port in each window from one locked head to the next, against the 213,333-cycle frame
OCCUPANCY_STIMULUS := --phases const --frames 25 --seed 262 --snr 25 \
  $(shell grep -v '^\#' dv/tests/cases/channel/echo_guard_945.txt)
OCCUPANCY_PLUSARGS := +test=echo_guard +seed=262 +frames=8 +max_frames=25 +scan=1 +occupancy

$(eval $(call hfs_cmd_test,top_occupancy_fh945,$(call top_build_on,large_chain),\
  $(call top_run_on,large_chain,top_occupancy_fh945,$(BUILD)/top_occupancy_fh945,\
    $(OCCUPANCY_STIMULUS),$(OCCUPANCY_PLUSARGS))))

$(BUILD)/results/top_occupancy_fh945.res: $(MODEL_TOOLS)

# The same at the worst setting the registers take: an echo at G (945), the largest margin that
# ACQ_PHASE.MARGIN accepts (255, or its bound in the register description when it has one) and
# the threshold factor at 0, so every head keeps all 64 taps. PN removal is held to its
# 33,000-cycle share per job and every frame must find its store free. The scan reaches
# 2L - m - 1, so above 76 it cannot publish the echo at G, and the second run takes 76 or the
# bound where that is lower, the margin at which PN removal reaches furthest.
OCCUPANCY_WORST_STIMULUS := --phases const --frames 25 --seed 263 --snr 25 \
  $(shell grep -v '^\#' dv/tests/cases/channel/echo_at_guard_945.txt)
OCCUPANCY_WORST_PLUSARGS := +test=echo_guard +seed=263 +frames=8 +max_frames=25 +scan=1 \
  +occupancy +thr_factor=0 +full_taps +pnr_share=33000

$(eval $(call hfs_cmd_test,top_occupancy_worst,$(call top_build_on,large_chain),\
  $(call top_run_on,large_chain,top_occupancy_worst,$(BUILD)/top_occupancy_worst,\
    $(OCCUPANCY_WORST_STIMULUS),$(OCCUPANCY_WORST_PLUSARGS) +margin=255 +margin_largest)))

$(eval $(call hfs_cmd_test,top_occupancy_worst_scan,$(call top_build_on,large_chain),\
  $(call top_run_on,large_chain,top_occupancy_worst_scan,$(BUILD)/top_occupancy_worst_scan,\
    $(OCCUPANCY_WORST_STIMULUS),$(OCCUPANCY_WORST_PLUSARGS) +margin=76 +margin_largest)))

$(BUILD)/results/top_occupancy_worst.res $(BUILD)/results/top_occupancy_worst_scan.res: \
  $(MODEL_TOOLS)
