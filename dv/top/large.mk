# Top-level tests on the large build: two antennas, 64 taps

# The tests that apply to both builds, with the stimulus and checks of their small twins
$(eval $(call hfs_cmd_test,top_smoke_large,$(TOP_BUILD_LARGE),\
  $(call top_run_large,top_smoke_large,$(BUILD)/top_smoke_large,$(TOP_AWGN) --frames 16 --seed 21 --snr 25,\
    +test=smoke +seed=21 +frames=3 +max_frames=16)))

$(eval $(call hfs_cmd_test,top_mer_large,$(TOP_BUILD_LARGE),\
  $(call top_run_large,top_mer_large,$(BUILD)/top_mer_large,$(TOP_AWGN) --frames 22 --seed 23 --snr 25,\
    +test=mer +seed=23 +frames=8 +max_frames=22) && \
  cd $(CURDIR) && $(MODEL_OUT)/hfs_ref $(BUILD)/top_mer_large/gen --margin 20 --taps $(TOP_TAPS_large) --threshold 8 \
    --avg-shift 0 --first-frame 1 >$(BUILD)/top_mer_large/ref.txt && \
  $(TOP_EVAL) mer $(BUILD)/top_mer_large 8))

$(eval $(call hfs_cmd_test,top_cfo_large,$(TOP_BUILD_LARGE),\
  $(call top_run_large,top_cfo_large,$(BUILD)/top_cfo_large,$(TOP_AWGN) --frames 30 --seed 24 --snr 20 \
    --cfo 200000 --sco 50,+test=cfo +seed=24 +frames=15 +max_frames=30) && \
  cd $(CURDIR) && $(TOP_EVAL) cfo $(BUILD)/top_cfo_large 16))

$(eval $(call hfs_joined_test,top_acq_large,$(TOP_BUILD_LARGE),\
  $(TOP_EVAL) acq $(BUILD)/top_acq_large $(TOP_ACQ_SEEDS)))
$(eval $(call hfs_test_part,top_acq_large,$(TOP_ACQ_SEEDS),xargs -I@ sh -c '$(call top_run_large,top_acq_large,\
    $(abspath $(BUILD))/top_acq_large/seed@,$(TOP_AWGN) --frames 14 --seed @ --snr 20 --cfo 200000 \
    --sco 50 $(TOP_ACQ_PLACE),+test=acq +seed=@ +max_frames=14) >$(abspath $(BUILD))/top_acq_large/seed@.log 2>&1; \
    $(call top_acq_ref,$(abspath $(BUILD))/top_acq_large/seed@,$(TOP_TAPS_large)); true'))

$(eval $(call hfs_cmd_test,top_stall_large,$(TOP_BUILD_LARGE),\
  $(call top_run_large,top_stall_large,$(BUILD)/top_stall_large,$(TOP_AWGN) --frames 32 --seed 25 --snr 25,\
    +test=stall +seed=25 +max_frames=32 +probe) && \
  cd $(CURDIR) && $(TOP_EVAL) stream $(BUILD)/top_stall_large))

$(eval $(call hfs_cmd_test,top_reset_adc_large,$(TOP_BUILD_LARGE),\
  $(call top_run_large,top_reset_adc_large,$(BUILD)/top_reset_adc_large,$(TOP_AWGN) --frames 30 --seed 26 --snr 25,\
    +test=reset_adc +seed=26 +max_frames=30 +probe) && \
  $(call top_reset_frames,$(BUILD)/top_reset_adc_large,$(TOP_TAPS_large))))

$(eval $(call hfs_cmd_test,top_reset_core_large,$(TOP_BUILD_LARGE),\
  $(call top_run_large,top_reset_core_large,$(BUILD)/top_reset_core_large,$(TOP_AWGN) --frames 30 --seed 27 \
    --snr 25,+test=reset_core +seed=27 +max_frames=30) && \
  $(call top_reset_frames,$(BUILD)/top_reset_core_large,$(TOP_TAPS_large))))


# Register tests on both builds: reset values from the register description, and the
# register block under traffic (commits, refused writes, interrupts, counters, snapshot)
top_resets = $(PYTHON) dv/top/reset_values.py sw/regmap.yaml $(BUILD)/$(1)/reset_values.txt

$(eval $(call hfs_cmd_test,top_reset_values,$(TOP_BUILD),$(call top_resets,top_reset_values) && \
  $(call top_run,top_reset_values,$(BUILD)/top_reset_values,$(TOP_AWGN) --frames 30 --seed 31 --snr 25,\
    +test=reset_values +seed=31 +max_frames=30)))

$(eval $(call hfs_cmd_test,top_reset_values_large,$(TOP_BUILD_LARGE),$(call top_resets,top_reset_values_large) && \
  $(call top_run_large,top_reset_values_large,$(BUILD)/top_reset_values_large,$(TOP_AWGN) --frames 30 --seed 31 \
    --snr 25,+test=reset_values +seed=31 +max_frames=30)))

# The resampler probe records the popped words, against which the overflow count is checked
$(eval $(call hfs_cmd_test,top_registers,$(TOP_BUILD),\
  $(call top_run,top_registers,$(BUILD)/top_registers,$(TOP_AWGN) --frames 48 --seed 32 --snr 25,\
    +test=registers +seed=32 +max_frames=48 +probe) && \
  cd $(CURDIR) && $(TOP_EVAL) overflow $(BUILD)/top_registers 1))

$(eval $(call hfs_cmd_test,top_registers_large,$(TOP_BUILD_LARGE),\
  $(call top_run_large,top_registers_large,$(BUILD)/top_registers_large,$(TOP_AWGN) --frames 48 --seed 32 \
    --snr 25,+test=registers +seed=32 +max_frames=48 +probe) && \
  cd $(CURDIR) && $(TOP_EVAL) overflow $(BUILD)/top_registers_large 2))

# Front end through the top level: the impaired and the clean run of one stimulus side by side
TOP_FE_STIM := $(TOP_AWGN) --frames 30 --seed 33 --snr 25
TOP_FE_ARGS := +test=frontend +seed=33 +max_frames=30 +iq_enable=1 +agc_settle=3
TOP_FE_IMPAIRED := +steps=1 +dc=40 +iq_gain_db=0.257 +iq_phase_deg=3
TOP_FE_CLEAN := +steps=0 +dc=0
top_frontend_on = rm -f $(abspath $(BUILD))/$(2)/*.log.run && \
  { $(call top_run_on,$(1),$(2),$(abspath $(BUILD))/$(2)/impaired,$(TOP_FE_STIM),$(TOP_FE_ARGS) $(TOP_FE_IMPAIRED)) \
      >$(abspath $(BUILD))/$(2)/impaired.log.run 2>&1 & \
    $(call top_run_on,$(1),$(2),$(abspath $(BUILD))/$(2)/clean,$(TOP_FE_STIM),$(TOP_FE_ARGS) $(TOP_FE_CLEAN)) \
      >$(abspath $(BUILD))/$(2)/clean.log.run 2>&1 & wait; } ; \
  cat $(abspath $(BUILD))/$(2)/impaired.log.run $(abspath $(BUILD))/$(2)/clean.log.run && \
  cd $(CURDIR) && $(TOP_EVAL) frontend $(2) $(BUILD)/$(2)/impaired $(BUILD)/$(2)/clean 8

$(eval $(call hfs_cmd_test,top_frontend,$(TOP_BUILD),$(call top_frontend_on,small,top_frontend)))
$(eval $(call hfs_cmd_test,top_frontend_large,$(TOP_BUILD_LARGE),$(call top_frontend_on,large,top_frontend_large)))

# Two antennas with their own channels at 25 and 15 dB, then one of them in a Rayleigh fade
TOP_MRC_PATHS := --paths 0:0:0,5:-8:60 --paths1 0:0:0,17:-6:-120
top_double = $(MODEL_OUT)/hfs_ref $(BUILD)/$(1)/gen --margin 20 --taps $(TOP_TAPS_large) --threshold 8 --avg-shift 0 \
  --first-frame 1 >$(BUILD)/$(1)/ref.txt && \
  $(MODEL_OUT)/hfs_ref $(BUILD)/$(1)/gen --antenna 0 --margin 20 --taps $(TOP_TAPS_large) --threshold 8 --avg-shift 0 \
  --first-frame 1 >$(BUILD)/$(1)/ref_better.txt

$(eval $(call hfs_cmd_test,top_large_mrc,$(TOP_BUILD_LARGE),\
  $(call top_run_large,top_large_mrc,$(BUILD)/top_large_mrc,$(TOP_AWGN) --frames 22 --seed 34 --snr 25 --snr1 15 \
    $(TOP_MRC_PATHS),+test=mer +seed=34 +frames=8 +max_frames=22) && \
  cd $(CURDIR) && $(call top_double,top_large_mrc) && $(TOP_EVAL) mrc $(BUILD)/top_large_mrc 8))

$(eval $(call hfs_cmd_test,top_large_fade,$(TOP_BUILD_LARGE),\
  $(call top_run_large,top_large_fade,$(BUILD)/top_large_fade,$(TOP_AWGN) --frames 26 --seed 35 --snr 25 --snr1 25 \
    --doppler1 100,+test=mer +seed=35 +frames=12 +max_frames=26) && \
  cd $(CURDIR) && $(call top_double,top_large_fade) && $(TOP_EVAL) fade $(BUILD)/top_large_fade 12))

# Interrupt flags whose cause is in the stimulus: boundary moves from an uncorrected clock offset
# with the log held, an echo beyond the clean span and one beyond the guard. Only the long-echo
# scan sees either echo at its true delay, so both run with it on.
TOP_SPAN_PATHS := --paths 0:0:0,300:-6:0
TOP_LONG_PATHS := --paths 0:0:0,500:-6:0
$(eval $(call hfs_cmd_test,top_irq_moves,$(TOP_BUILD),\
  $(call top_run,top_irq_moves,$(BUILD)/top_irq_moves,$(TOP_AWGN) --frames 32 --seed 36 --snr 25 --sco 150,\
    +test=moves +seed=36 +max_frames=32 +trk_enable=1)))

$(eval $(call hfs_cmd_test,top_irq_span,$(TOP_BUILD),\
  $(call top_run,top_irq_span,$(BUILD)/top_irq_span,$(TOP_AWGN) --frames 16 --seed 37 --snr 25 \
    $(TOP_SPAN_PATHS),+test=channel_flag +seed=37 +max_frames=16 +scan_enable=1 +flag=7 \
    +flag_name=SPAN_WARN)))

$(eval $(call hfs_cmd_test,top_irq_long_echo,$(TOP_BUILD),\
  $(call top_run,top_irq_long_echo,$(BUILD)/top_irq_long_echo,$(TOP_AWGN) --frames 16 --seed 38 --snr 25 \
    $(TOP_LONG_PATHS),+test=channel_flag +seed=38 +max_frames=16 +scan_enable=1 +flag=8 \
    +flag_name=LONG_ECHO)))

# CIR snapshot over APB against the channel estimate of the same head, itself checked by the model
top_snapshot_on = rm -rf $(addprefix $(BUILD)/$(2)/,$(CHAIN_DIRS)) && \
  mkdir -p $(addprefix $(BUILD)/$(2)/,$(CHAIN_DIRS)) && \
  $(call top_run_on,$(1),$(2),$(BUILD)/$(2),$(TOP_AWGN) --frames 14 --seed 39 --snr 25,\
    +test=snapshot +seed=39 +max_frames=14 +probe +chain) && \
  cd $(CURDIR) && $(MODEL_OUT)/hfs_check chest $(BUILD)/$(2)/chest && $(TOP_EVAL) snapshot $(BUILD)/$(2)

$(eval $(call hfs_cmd_test,top_snapshot,$(TOP_BUILD),$(call top_snapshot_on,small,top_snapshot)))
$(eval $(call hfs_cmd_test,top_snapshot_large,$(TOP_BUILD_LARGE),$(call top_snapshot_on,large,top_snapshot_large)))

TOP_LARGE_TESTS := $(addsuffix _large,$(TOP_TESTS)) top_reset_values top_reset_values_large \
  top_registers top_registers_large top_frontend top_frontend_large top_large_mrc top_large_fade \
  top_irq_moves top_irq_span top_irq_long_echo top_snapshot top_snapshot_large
$(addprefix $(BUILD)/results/,$(addsuffix .res,$(TOP_LARGE_TESTS))): $(MODEL_TOOLS)
