# Multipath, fading and echo tests of the small build, and the fading statistics of the model
CHANNEL_CASES := dv/tests/cases/channel
channel_profile = $(shell grep -v '^\#' $(CHANNEL_CASES)/$(1).txt)

# The double model as configured for the RTL runs, and with the true channel for paths past the
# clean span
CHANNEL_REF := --margin 20 --taps 32 --threshold 8 --avg-shift 0 --first-frame 1
CHANNEL_REF_TRUE := $(CHANNEL_REF) --channel true
CHANNEL_REF_SCAN := $(CHANNEL_REF) --scan 1 --path-thr 32

# One seed read from the input: name, generator flags, plusargs, double-model flags, and the
# testbench scenario when it is not the name without its prefix. Each seed writes its own log,
# and top_eval reads every log before it measures the figures.
channel_seed = xargs -I@ sh -c '$(call top_run,$(1),\
  $(abspath $(BUILD)/$(1))/seed@,--seed @ $(2),+test=$(or $(5),$(patsubst top_%,%,$(1))) +seed=@ $(3)) \
  >$(abspath $(BUILD)/$(1))/seed@.log 2>&1; cd $(CURDIR) && $(MODEL_OUT)/hfs_ref \
  $(BUILD)/$(1)/seed@/gen $(4) >$(BUILD)/$(1)/seed@/ref.txt 2>$(BUILD)/$(1)/seed@/ref.log; true'

# Seeds of one test, each a job of its own: name, seeds, then the arguments of channel_seed
channel_parts = $(eval $(call hfs_test_part,$(1),$(2),$(call channel_seed,$(1),$(3),$(4),$(5),$(6))))

# Echo runs record the equalizer jobs for the noise check. The double model with the long-echo
# path starts its scan on the generated frame of the run's first locked head, so both average
# their far slots over the same heads, and the true-channel model runs beside it.
echo_seed = xargs -I@ sh -c '$(call top_run,$(1),\
  $(abspath $(BUILD)/$(1))/seed@,--seed @ $(2),+test=$(or $(4),$(patsubst top_%,%,$(1))) +seed=@ \
  +probe $(3)) >$(abspath $(BUILD)/$(1))/seed@.log 2>&1; cd $(CURDIR) && \
  $(TOP_EVAL) lockframe $(BUILD)/$(1)/seed@ $(BUILD)/$(1)/seed@/lock.txt \
  >$(BUILD)/$(1)/seed@/ref.log 2>&1 && $(MODEL_OUT)/hfs_ref $(BUILD)/$(1)/seed@/gen \
  $(CHANNEL_REF_SCAN) --lock-file $(BUILD)/$(1)/seed@/lock.txt >$(BUILD)/$(1)/seed@/ref.txt \
  2>>$(BUILD)/$(1)/seed@/ref.log; $(MODEL_OUT)/hfs_ref $(BUILD)/$(1)/seed@/gen $(CHANNEL_REF_TRUE) \
  >$(BUILD)/$(1)/seed@/ref_true.txt 2>>$(BUILD)/$(1)/seed@/ref.log; true'

echo_parts = $(eval $(call hfs_test_part,$(1),$(2),$(call echo_seed,$(1),$(3),$(4),$(5))))

# A test of one seed runs it in its own job slot
channel_seeds = echo $(2) | $(call channel_seed,$(1),$(3),$(4),$(5),$(6))
echo_seeds = echo $(2) | $(call echo_seed,$(1),$(3),$(4),$(5))

CHANNEL_MULTIPATH_SEEDS := 211 212 213
$(eval $(call hfs_joined_test,top_multipath,$(TOP_BUILD),\
  $(TOP_EVAL) channel $(BUILD)/top_multipath mer 8 $(CHANNEL_MULTIPATH_SEEDS)))
$(call channel_parts,top_multipath,$(CHANNEL_MULTIPATH_SEEDS),--phases const --frames 22 \
  --snr 25 $(call channel_profile,three_path),+frames=8 +max_frames=22 +scan=1,$(CHANNEL_REF))

# Three seeds at 100 Hz Doppler and one each at 10 and 50 Hz
CHANNEL_FADING_SEEDS := 221 222 223
CHANNEL_FADING_SLOW := 224
CHANNEL_FADING_MEDIUM := 225
CHANNEL_FADING_RUN := --phases const --frames 66 --snr 25 $(call channel_profile,three_path)
$(eval $(call hfs_joined_test,top_fading,$(TOP_BUILD),\
  $(TOP_EVAL) channel $(BUILD)/top_fading mer 50 $(CHANNEL_FADING_SEEDS) $(CHANNEL_FADING_SLOW) \
    $(CHANNEL_FADING_MEDIUM)))
$(call channel_parts,top_fading,$(CHANNEL_FADING_SEEDS),$(CHANNEL_FADING_RUN) --doppler 100,\
  +frames=50 +max_frames=66,$(CHANNEL_REF))
$(call channel_parts,top_fading,$(CHANNEL_FADING_SLOW),$(CHANNEL_FADING_RUN) --doppler 10,\
  +frames=50 +max_frames=66,$(CHANNEL_REF))
$(call channel_parts,top_fading,$(CHANNEL_FADING_MEDIUM),$(CHANNEL_FADING_RUN) --doppler 50,\
  +frames=50 +max_frames=66,$(CHANNEL_REF))

CHANNEL_PREPATH_SEEDS := 231 232
$(eval $(call hfs_joined_test,top_prepath_fade,$(TOP_BUILD),\
  $(TOP_EVAL) channel $(BUILD)/top_prepath_fade prepath 30 $(CHANNEL_PREPATH_SEEDS)))
$(call channel_parts,top_prepath_fade,$(CHANNEL_PREPATH_SEEDS),--phases const --frames 42 \
  --snr 25 $(call channel_profile,prepath_fade),+until=37 +max_frames=42 +bsw=120 +fsw=120,\
  $(CHANNEL_REF))

CHANNEL_SWITCH_SEEDS := 241 242
$(eval $(call hfs_joined_test,top_switch,$(TOP_BUILD),\
  $(TOP_EVAL) channel $(BUILD)/top_switch switch 8 $(CHANNEL_SWITCH_SEEDS)))
$(call channel_parts,top_switch,$(CHANNEL_SWITCH_SEEDS),--phases const --frames 40 \
  --snr 25 $(call channel_profile,switch),+until=36 +max_frames=40,$(CHANNEL_REF))

# The deep fades and the echo beyond G run with the frame-rate alias check on (two heads), since
# their coarse estimates can land a frame rate off and the MER rule cannot see such a lock
# The signal returns at frame 27.52 of the schedule, and the first valid frame after it must
# follow within 12 frames. The run goes on past that, so a late relock still shows its figure.
CHANNEL_FADE_ALL_SEEDS := 251 252
$(eval $(call hfs_joined_test,top_fade_all,$(TOP_BUILD),\
  $(TOP_EVAL) channel $(BUILD)/top_fade_all none 0 $(CHANNEL_FADE_ALL_SEEDS)))
$(call channel_parts,top_fade_all,$(CHANNEL_FADE_ALL_SEEDS),--phases const --frames 44 \
  --snr 25 $(call channel_profile,fade_all),+until=19 +frames=2 +max_frames=44 +alias_heads=2 \
  +return=27.52,$(CHANNEL_REF))

# FH420 with an echo at 300 (seed 261) and FH945 with an echo at 800 (seed 262)
$(eval $(call hfs_joined_test,top_echo_guard,$(TOP_BUILD),\
  $(TOP_EVAL) channel $(BUILD)/top_echo_guard echo 8 261 262))
$(call echo_parts,top_echo_guard,261,--phases const --frames 22 --snr 25 \
  $(call channel_profile,echo_guard_420),+frames=8 +max_frames=22 +scan=1)
$(call echo_parts,top_echo_guard,262,--phases const --frames 22 --snr 25 \
  $(call channel_profile,echo_guard_945),+frames=8 +max_frames=25 +scan=1)

# The FH420 guard case over 24 delivered frames, which shows how the far slots settle: the
# true-channel loss is printed over delivered frames 1 to 8 and 17 to 24
$(eval $(call hfs_cmd_test,top_echo_guard_long,$(TOP_BUILD),\
  $(call echo_seeds,top_echo_guard_long,261,--phases const --frames 40 --snr 25 \
    $(call channel_profile,echo_guard_420),+frames=24 +max_frames=40 +scan=1,echo_guard) && \
  $(TOP_EVAL) channel $(BUILD)/top_echo_guard_long echolong 24 261))

$(eval $(call hfs_cmd_test,top_echo_beyond,$(TOP_BUILD),\
  $(call channel_seeds,top_echo_beyond,271,--phases const --frames 16 --snr 25 \
    $(call channel_profile,echo_beyond),+frames=6 +max_frames=16 +scan=1 +alias_heads=2,\
    $(CHANNEL_REF)) && \
  $(TOP_EVAL) channel $(BUILD)/top_echo_beyond none 0 271))

# Fifty frames of AWGN at 25 dB: the MER limit over every delivered frame, and one lock that
# holds throughout
$(eval $(call hfs_cmd_test,top_mer_long,$(TOP_BUILD),\
  $(call channel_seeds,top_mer_long,28,$(TOP_AWGN) --frames 66 --snr 25,\
    +frames=50 +max_frames=66,$(CHANNEL_REF)) && \
  $(TOP_EVAL) channel $(BUILD)/top_mer_long every 50 28))

# A pre-echo 6 dB above the main path, acquired from 200 kHz with the alias check on
$(eval $(call hfs_cmd_test,top_prepath_strong,$(TOP_BUILD),\
  $(call channel_seeds,top_prepath_strong,291,--phases const --frames 22 --snr 25 --cfo 200000 \
    $(call channel_profile,prepath_strong),+frames=8 +max_frames=22 +alias_heads=2 +scan=1,\
    $(CHANNEL_REF)) && \
  $(TOP_EVAL) channel $(BUILD)/top_prepath_strong every 8 291))

# One -6 dB echo per run past the clean span: name, seed, head mode, delay, frame limit.
# Every delivered frame counts.
define channel_echo_case
$$(eval $$(call hfs_cmd_test,$(1),$$(TOP_BUILD),\
  $$(call echo_seeds,$(1),$(2),--phases const --frames 22 --snr 25 --head $(3) \
    --paths 0:0:0$$(comma)$(4):-6:45,+frames=8 +max_frames=$(5) +scan=1,echo_sweep) && \
  $$(TOP_EVAL) channel $$(BUILD)/$(1) echo 8 $(2)))
CHANNEL_ECHO_TESTS += $(1)
endef

comma := ,
CHANNEL_ECHO_TESTS :=
$(eval $(call channel_echo_case,top_echo_fh420_170,281,420,170,22))
$(eval $(call channel_echo_case,top_echo_fh420_250,282,420,250,22))
$(eval $(call channel_echo_case,top_echo_fh420_350,283,420,350,22))
$(eval $(call channel_echo_case,top_echo_fh420_410,284,420,410,22))
$(eval $(call channel_echo_case,top_echo_fh945_450,285,945,450,25))
$(eval $(call channel_echo_case,top_echo_fh945_600,286,945,600,25))
$(eval $(call channel_echo_case,top_echo_fh945_900,287,945,900,25))

# Two -6 and -9 dB echoes past L - m in one run, each published by the scan and carried by a far
# slot of its own: FH420 at 250 and 350 (seed 288) and FH945 at 600 and 850 (seed 289)
$(eval $(call hfs_joined_test,top_echo_two_far,$(TOP_BUILD),\
  $(TOP_EVAL) channel $(BUILD)/top_echo_two_far echo 8 288 289))
$(call echo_parts,top_echo_two_far,288,--phases const --frames 22 --snr 25 \
  $(call channel_profile,two_far_420),+frames=8 +max_frames=22 +scan=1 \
  +far_delays=250:350,echo_sweep)
$(call echo_parts,top_echo_two_far,289,--phases const --frames 22 --snr 25 \
  $(call channel_profile,two_far_945),+frames=8 +max_frames=25 +scan=1 \
  +far_delays=600:850,echo_sweep)

# The same delays with both echoes at -6 dB. At -9 dB the second echo sits at the scan's path
# threshold (path_thr 32 is -9.03 dB), so it drops out of the published delays on some heads;
# here both stay well above it. FH420 is seed 290 and FH945 seed 291.
$(eval $(call hfs_joined_test,top_echo_two_far_strong,$(TOP_BUILD),\
  $(TOP_EVAL) channel $(BUILD)/top_echo_two_far_strong echo 8 290 291))
$(call echo_parts,top_echo_two_far_strong,290,--phases const --frames 22 --snr 25 \
  $(call channel_profile,two_far_strong_420),+frames=8 +max_frames=22 +scan=1 \
  +far_delays=250:350,echo_sweep)
$(call echo_parts,top_echo_two_far_strong,291,--phases const --frames 22 --snr 25 \
  $(call channel_profile,two_far_strong_945),+frames=8 +max_frames=25 +scan=1 \
  +far_delays=600:850,echo_sweep)

# Span warning: none over fifty frames of the static three paths, and a path past the clean
# span flagged by the second locked head. The clean run may leave one false lock by the alias
# rule, so its carrier check counts the heads of the last lock only.
$(eval $(call hfs_cmd_test,top_span_clean,$(TOP_BUILD),\
  $(call channel_seeds,top_span_clean,301,--phases const --frames 66 --snr 25 \
    $(call channel_profile,three_path),+frames=50 +max_frames=66 +scan=1,$(CHANNEL_REF)) && \
  $(TOP_EVAL) channel $(BUILD)/top_span_clean span 0 301))

$(eval $(call hfs_cmd_test,top_span_beyond,$(TOP_BUILD),\
  $(call channel_seeds,top_span_beyond,302,--phases const --frames 22 --snr 25 \
    $(call channel_profile,span_beyond),+frames=8 +max_frames=22 +scan=1 +span_heads=2,\
    $(CHANNEL_REF_TRUE)) && \
  $(TOP_EVAL) channel $(BUILD)/top_span_beyond none 0 302))

# Rayleigh statistics at 10, 50 and 100 Hz, the true channel of the generator against its samples
# on six paths, and the estimated and true channels within 0.3 dB of each other on three integer
# paths fading at 100 Hz
MODEL_CHANNEL_DIR := $(BUILD)/model_fading
MODEL_CHANNEL_FADING := $(MODEL_CHANNEL_DIR)/fading
$(eval $(call hfs_cmd_test,model_fading,ls $(MODEL_TOOLS),\
  mkdir -p $(MODEL_CHANNEL_DIR)/six420 $(MODEL_CHANNEL_DIR)/six945 $(MODEL_CHANNEL_FADING) && \
  $(MODEL_OUT)/hfs_selftest fading && \
  $(MODEL_OUT)/hfs_gen --out $(MODEL_CHANNEL_FADING) --frames 10 --seed 5 --snr 25 \
    --doppler 100 --paths $(MODEL_THREE_PATHS) && \
  $(MODEL_OUT)/hfs_ref $(MODEL_CHANNEL_FADING) $(CHANNEL_REF) \
    --mer-out $(MODEL_CHANNEL_FADING)/estimated.txt && \
  $(MODEL_OUT)/hfs_ref $(MODEL_CHANNEL_FADING) $(CHANNEL_REF_TRUE) --mer-out \
    $(MODEL_CHANNEL_FADING)/true.txt --mer-min-file $(MODEL_CHANNEL_FADING)/estimated.txt \
    --mer-slack 0.3 && \
  $(MODEL_OUT)/hfs_ref $(MODEL_CHANNEL_FADING) $(CHANNEL_REF) \
    --mer-min-file $(MODEL_CHANNEL_FADING)/true.txt --mer-slack 0.3 && \
  $(MODEL_OUT)/hfs_gen --out $(MODEL_CHANNEL_DIR)/six420 --frames 5 --seed 6 \
    $(call channel_profile,six_path_420) && \
  $(MODEL_OUT)/hfs_ref $(MODEL_CHANNEL_DIR)/six420 --channel true --mer-min 45 && \
  $(MODEL_OUT)/hfs_gen --out $(MODEL_CHANNEL_DIR)/six945 --frames 5 --seed 7 \
    $(call channel_profile,six_path_945) && \
  $(MODEL_OUT)/hfs_ref $(MODEL_CHANNEL_DIR)/six945 --channel true --mer-min 45))

CHANNEL_TESTS := top_multipath top_fading top_prepath_fade top_switch top_fade_all top_echo_guard \
  top_echo_guard_long top_echo_beyond model_fading top_mer_long top_prepath_strong top_span_clean top_span_beyond \
  top_echo_two_far top_echo_two_far_strong $(CHANNEL_ECHO_TESTS)
$(addprefix $(BUILD)/results/,$(addsuffix .res,$(CHANNEL_TESTS))): $(MODEL_TOOLS)
