# MER against the double model over sample-clock error and initial sampling phase

# One case: name, seed, SCO in ppm, initial sampling offset in symbols
define top_mer_case
$$(eval $$(call hfs_cmd_test,$(1),$$(TOP_BUILD),\
  $$(call top_run,$(1),$$(BUILD)/$(1),$$(TOP_AWGN) --frames 22 --seed $(2) --snr 25 --sco $(3) \
    --timing $(4),+test=mer +seed=$(2) +frames=8 +max_frames=22) && \
  cd $$(CURDIR) && $$(MODEL_OUT)/hfs_ref $$(BUILD)/$(1)/gen --margin 20 --taps $$(TOP_TAPS_small) \
    --threshold 8 --avg-shift 0 --first-frame 1 >$$(BUILD)/$(1)/ref.txt && \
  $$(TOP_EVAL) mer $$(BUILD)/$(1) 8))
TOP_TIMING_TESTS += $(1)
endef

TOP_TIMING_TESTS :=
$(eval $(call top_mer_case,top_mer_sco0_t00,41,0,0))
$(eval $(call top_mer_case,top_mer_sco0_t25,42,0,0.25))
$(eval $(call top_mer_case,top_mer_sco0_t50,43,0,0.5))
$(eval $(call top_mer_case,top_mer_sco50_t00,44,50,0))
$(eval $(call top_mer_case,top_mer_sco50_t25,45,50,0.25))
$(eval $(call top_mer_case,top_mer_sco50_t50,46,50,0.5))
$(eval $(call top_mer_case,top_mer_sco100_t00,47,100,0))
$(eval $(call top_mer_case,top_mer_sco100_t25,48,100,0.25))
$(eval $(call top_mer_case,top_mer_sco100_t50,49,100,0.5))
$(eval $(call top_mer_case,top_mer_scom100_t50,50,-100,0.5))

$(addprefix $(BUILD)/results/,$(addsuffix .res,$(TOP_TIMING_TESTS))): $(MODEL_TOOLS)
