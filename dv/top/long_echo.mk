# Echoes past L - m with the long-echo scan on, in the setting of the lock tests

# One run of a build with its two double models, the estimating one and the true channel: name,
# build, seed, generator flags, plusargs, testbench scenario, estimating-model flags. The model
# flags may name the lock file, which the run's first locked head gives.
decisions_run = { $(call top_run_on,$(2),$(1),$(abspath $(BUILD)/$(1))/seed$(3),--seed $(3) $(4),\
    +test=$(6) +seed=$(3) $(5)) >$(abspath $(BUILD)/$(1))/seed$(3).log 2>&1; true; } && \
  cd $(CURDIR) && $(TOP_EVAL) lockframe $(BUILD)/$(1)/seed$(3) $(BUILD)/$(1)/seed$(3)/lock.txt && \
  $(MODEL_OUT)/hfs_ref $(BUILD)/$(1)/seed$(3)/gen $(7) >$(BUILD)/$(1)/seed$(3)/ref.txt && \
  $(MODEL_OUT)/hfs_ref $(BUILD)/$(1)/seed$(3)/gen --channel true --margin 20 \
    --taps $(TOP_TAPS_$(2)) --first-frame 1 >$(BUILD)/$(1)/seed$(3)/ref_true.txt

# One echo test: name, build, seed, generator flags, channel profile, plusargs, wrong decisions
# allowed per frame. The double model runs its long-echo path from the run's first locked head,
# as in channel.mk.
define long_echo_case
$$(eval $$(call hfs_cmd_test,$(1),$$(call top_build_on,$(2)),\
  $$(call decisions_run,$(1),$(2),$(3),$(4) $$(call channel_profile,$(strip $(5))),$(6),echo_sweep,\
    $$(subst --taps 32,--taps $$(TOP_TAPS_$(2)),$$(LONG_ECHO_REF)) \
    --lock-file $$(BUILD)/$(1)/seed$(3)/lock.txt) && \
  $$(TOP_EVAL) channel $$(BUILD)/$(1) decisions $(7) $(3)))
LONG_ECHO_TESTS += $(1)
endef

LONG_ECHO_SETTING := +frames=8 +scan_enable=1 $(LOCK_SETTING)

# The lock setting averages the channel estimate, so the estimating double model takes the
# same avg_shift. Its count of wrong decisions is printed beside the RTL's and is no limit.
LONG_ECHO_AVG_SHIFT := $(patsubst +avg_shift=%,%,$(filter +avg_shift=%,$(LOCK_SETTING)))
LONG_ECHO_REF := $(subst --avg-shift 0,--avg-shift $(LONG_ECHO_AVG_SHIFT),$(CHANNEL_REF_SCAN))
LONG_ECHO_TESTS :=

# Wrong decisions allowed per delivered frame, at least twice the most that the double model of
# the true channel makes on any frame of the same stimulus (123 and 120 at FH420, 146 at FH945 and
# 11 on the large build)
LONG_ECHO_WRONG_420 := 250
LONG_ECHO_WRONG_945 := 300
LONG_ECHO_WRONG_LARGE := 25

# FH420 with the echo at 300.2, 300.5 and 300.0 symbols
$(eval $(call long_echo_case,top_long_echo_frac,small,401,$(LOCK_FH420) --frames 22,\
  echo_frac_420,+max_frames=22 +far_delays=300 $(LONG_ECHO_SETTING),$(LONG_ECHO_WRONG_420)))
# Halfway between two lags: the scan publishes the pulse once, at 300 or 301
$(eval $(call long_echo_case,top_long_echo_half,small,405,$(LOCK_FH420) --frames 22,\
  echo_half_420,+max_frames=22 +far_delays=300 $(LONG_ECHO_SETTING),$(LONG_ECHO_WRONG_420)))
$(eval $(call long_echo_case,top_long_echo_300,small,402,$(LOCK_FH420) --frames 22,\
  echo_int_420,+max_frames=22 +far_delays=300 $(LONG_ECHO_SETTING),$(LONG_ECHO_WRONG_420)))

# FH945 with the echo at 800 symbols
$(eval $(call long_echo_case,top_long_echo_945,small,403,$(LOCK_FH945) --frames 22,\
  echo_guard_945,+max_frames=25 +far_delays=800 $(LONG_ECHO_SETTING),$(LONG_ECHO_WRONG_945)))

# Large build with two echoes at 250 and 350 symbols
$(eval $(call long_echo_case,top_long_echo_two_large,large,404,$(LOCK_FH420) --frames 22,\
  two_far_strong_420,+max_frames=22 +far_delays=250:350 $(LONG_ECHO_SETTING),\
  $(LONG_ECHO_WRONG_LARGE)))

# The 300.2 echo on three more seeds, one part per seed. The fitted pulse is sensitive to
# the fraction it picks (1/64 symbol costs about 30 wrong decisions per frame here), which
# one seed does not show.
long_echo_seed = xargs -I@ sh -c '$(call top_run_on,$(2),$(1),$(abspath $(BUILD)/$(1))/seed@,\
  --seed @ $(3),+test=$(strip $(5)) +seed=@ $(4)) >$(abspath $(BUILD)/$(1))/seed@.log 2>&1; \
  cd $(CURDIR) && $(TOP_EVAL) lockframe $(BUILD)/$(1)/seed@ $(BUILD)/$(1)/seed@/lock.txt && \
  $(MODEL_OUT)/hfs_ref $(BUILD)/$(1)/seed@/gen $(6) --lock-file $(BUILD)/$(1)/seed@/lock.txt \
    >$(BUILD)/$(1)/seed@/ref.txt && \
  $(MODEL_OUT)/hfs_ref $(BUILD)/$(1)/seed@/gen --channel true --margin 20 \
    --taps $(TOP_TAPS_$(2)) --first-frame 1 >$(BUILD)/$(1)/seed@/ref_true.txt; true'

# The true-channel model of seed 414 makes 126 wrong decisions on one frame, so there the fixed
# limit is a little under twice its worst frame.
LONG_ECHO_FRAC_SEEDS := 412 413 414 415
$(eval $(call hfs_joined_test,top_long_echo_frac_seeds,$(call top_build_on,small),\
  $(TOP_EVAL) channel $(BUILD)/top_long_echo_frac_seeds decisions $(LONG_ECHO_WRONG_420) \
    $(LONG_ECHO_FRAC_SEEDS)))
$(eval $(call hfs_test_part,top_long_echo_frac_seeds,$(LONG_ECHO_FRAC_SEEDS),\
  $(call long_echo_seed,top_long_echo_frac_seeds,small,$(LOCK_FH420) --frames 22 \
    $(call channel_profile,echo_frac_420),+max_frames=22 +far_delays=300 $(LONG_ECHO_SETTING),\
    echo_sweep,$(LONG_ECHO_REF))))

$(addprefix $(BUILD)/results/,$(addsuffix .res,$(LONG_ECHO_TESTS) \
  $(addprefix top_long_echo_frac_seeds.,$(LONG_ECHO_FRAC_SEEDS)))): $(MODEL_TOOLS)

# Echoes between two lags, with the far paths placed before the first delivered frame. These
# parts set no +far_delays, because the placed check already covers the published lags and an
# echo between two lags may be published at one of them or at both. One part per seed: name,
# seed, build, generator flags, channel profile, plusargs.
long_echo_placed_part = $(eval $(call hfs_test_part,$(1),$(2),\
  $(call long_echo_seed,$(1),$(3),$(4) $(call channel_profile,$(strip $(5))),$(6) $(LONG_ECHO_SETTING),\
    echo_sweep,$(subst --taps 32,--taps $(TOP_TAPS_$(3)),$(LONG_ECHO_REF)))))
LONG_ECHO_PLACED_PARTS :=

# FH420 with the echo at 300.5 on the large build (the true-channel model makes none)
$(eval $(call hfs_joined_test,top_long_echo_half_large,$(call top_build_on,large),\
  $(TOP_EVAL) channel $(BUILD)/top_long_echo_half_large placed $(LONG_ECHO_WRONG_LARGE) 406))
$(call long_echo_placed_part,top_long_echo_half_large,406,large,$(LOCK_FH420) --frames 22,\
  echo_half_420,+max_frames=22)
LONG_ECHO_PLACED_PARTS += top_long_echo_half_large.406

# FH420 on the small build at 300.25 (seed 421), 300.75 (426), 240.5 just past L - m (423) and
# 380.5 (424). The true-channel model makes at most 116, 119, 112 and 123 wrong decisions.
LONG_ECHO_SWEEP := 421:echo_quarter_420 426:echo_three_quarter_420 423:echo_near_half_420 \
  424:echo_late_half_420
$(eval $(call hfs_joined_test,top_long_echo_frac_sweep,$(call top_build_on,small),\
  $(TOP_EVAL) channel $(BUILD)/top_long_echo_frac_sweep placed $(LONG_ECHO_WRONG_420) \
    $(foreach case,$(LONG_ECHO_SWEEP),$(word 1,$(subst :, ,$(case))))))
$(foreach case,$(LONG_ECHO_SWEEP),$(call long_echo_placed_part,top_long_echo_frac_sweep,\
  $(word 1,$(subst :, ,$(case))),small,$(LOCK_FH420) --frames 22,$(word 2,$(subst :, ,$(case))),\
  +max_frames=22))
LONG_ECHO_PLACED_PARTS += $(foreach case,$(LONG_ECHO_SWEEP),\
  top_long_echo_frac_sweep.$(word 1,$(subst :, ,$(case))))

# FH945 with the echo at 800.5 (seed 434) and at 800 (seeds 432 and 433). The true-channel
# model makes at most 149, 146 and 149 wrong decisions.
$(eval $(call hfs_joined_test,top_long_echo_945_seeds,$(call top_build_on,small),\
  $(TOP_EVAL) channel $(BUILD)/top_long_echo_945_seeds placed $(LONG_ECHO_WRONG_945) 434 432 433))
$(call long_echo_placed_part,top_long_echo_945_seeds,434,small,$(LOCK_FH945) --frames 22,\
  echo_half_945,+max_frames=25)
$(call long_echo_placed_part,top_long_echo_945_seeds,432 433,small,$(LOCK_FH945) --frames 22,\
  echo_guard_945,+max_frames=25)
LONG_ECHO_PLACED_PARTS += $(addprefix top_long_echo_945_seeds.,434 432 433)

# FH420 with the echo at 234.5, between the last near lag (234) and the first far lag (235),
# which the pair rule does not join because they lie in two ranks. The placed check takes the
# echo as published when the scan publishes 234 or 235. The true-channel model makes at most
# 108, 104 and 125 wrong decisions on seeds 451 to 453, and 0, 4 and 0 on the large build.
LONG_ECHO_BORDER_SEEDS := 451 452 453
$(eval $(call hfs_joined_test,top_long_echo_border,$(call top_build_on,small),\
  $(TOP_EVAL) channel $(BUILD)/top_long_echo_border placed $(LONG_ECHO_WRONG_420) \
    $(LONG_ECHO_BORDER_SEEDS)))
$(call long_echo_placed_part,top_long_echo_border,$(LONG_ECHO_BORDER_SEEDS),small,\
  $(LOCK_FH420) --frames 22,echo_border_420,+max_frames=22)
LONG_ECHO_PLACED_PARTS += $(addprefix top_long_echo_border.,$(LONG_ECHO_BORDER_SEEDS))

LONG_ECHO_BORDER_LARGE_SEEDS := 454 455 456
$(eval $(call hfs_joined_test,top_long_echo_border_large,$(call top_build_on,large),\
  $(TOP_EVAL) channel $(BUILD)/top_long_echo_border_large placed $(LONG_ECHO_WRONG_LARGE) \
    $(LONG_ECHO_BORDER_LARGE_SEEDS)))
$(call long_echo_placed_part,top_long_echo_border_large,$(LONG_ECHO_BORDER_LARGE_SEEDS),large,\
  $(LOCK_FH420) --frames 22,echo_border_420,+max_frames=22)
LONG_ECHO_PLACED_PARTS += $(addprefix top_long_echo_border_large.,$(LONG_ECHO_BORDER_LARGE_SEEDS))

# FH945 with the echo on the lag at 800 (0.9 rad), where the first delivered frames count as
# much as the later ones. Seventeen frames from reset deliver only four, so these run as long
# as the other FH945 tests. The true-channel model makes at most 147 and 146 wrong decisions on
# seeds 457 and 458, and 2 on seed 459 of the large build.
LONG_ECHO_FIRST_SEEDS := 457 458
$(eval $(call hfs_joined_test,top_long_echo_945_first,$(call top_build_on,small),\
  $(TOP_EVAL) channel $(BUILD)/top_long_echo_945_first placed $(LONG_ECHO_WRONG_945) \
    $(LONG_ECHO_FIRST_SEEDS)))
$(call long_echo_placed_part,top_long_echo_945_first,$(LONG_ECHO_FIRST_SEEDS),small,\
  $(LOCK_FH945) --frames 22,echo_800_945,+max_frames=25)
LONG_ECHO_PLACED_PARTS += $(addprefix top_long_echo_945_first.,$(LONG_ECHO_FIRST_SEEDS))

$(eval $(call hfs_joined_test,top_long_echo_945_first_large,$(call top_build_on,large),\
  $(TOP_EVAL) channel $(BUILD)/top_long_echo_945_first_large placed $(LONG_ECHO_WRONG_LARGE) \
    459))
$(call long_echo_placed_part,top_long_echo_945_first_large,459,large,\
  $(LOCK_FH945) --frames 22,echo_800_945,+max_frames=25)
LONG_ECHO_PLACED_PARTS += top_long_echo_945_first_large.459

# FH420 with two -6 dB echoes at 250 (0.4 rad) and 350 (-1.3 rad). With these phases the
# true-channel model makes 233 to 287 wrong decisions on every frame of seed 460 (17.82 dB over
# frames 1 to 20), so the 250 of the one-echo cases is below what it reaches. The limit is
# therefore twice its worst frame, which is how the requirement states it.
LONG_ECHO_WRONG_TWO_PHASE := 574
$(eval $(call hfs_joined_test,top_long_echo_two_phase,$(call top_build_on,small),\
  $(TOP_EVAL) channel $(BUILD)/top_long_echo_two_phase placed $(LONG_ECHO_WRONG_TWO_PHASE) 460))
$(call long_echo_placed_part,top_long_echo_two_phase,460,small,$(LOCK_FH420) --frames 22,\
  two_far_phase_420,+max_frames=22)
LONG_ECHO_PLACED_PARTS += top_long_echo_two_phase.460

$(addprefix $(BUILD)/results/,$(addsuffix .res,$(LONG_ECHO_PLACED_PARTS))): $(MODEL_TOOLS)
