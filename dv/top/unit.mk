# Top-level tests: one Verilator model per build, each in its own object folder
TOP_TB := dv/top/top_tb_pkg.sv dv/top/top_probes.sv dv/top/top_binds.sv dv/top/top_cover.sv \
  dv/top/tb_top.sv
TOP_TB_INC := $(wildcard dv/top/*.svh)
TOP_EVAL := $(BUILD)/top_model/top_eval
TOP_OUT_small := $(BUILD)/top_model
TOP_OUT_large := $(BUILD)/top_model_large
TOP_SIM_small := $(TOP_OUT_small)/obj/sim
TOP_SIM_large := $(TOP_OUT_large)/obj/sim
TOP_ANTENNAS_small := 1
TOP_ANTENNAS_large := 2
TOP_TAPS_small := 32
TOP_TAPS_large := 64
TOP_OUT_small_chain := $(BUILD)/top_model_chain
TOP_OUT_large_chain := $(BUILD)/top_model_large_chain
TOP_SIM_small_chain := $(TOP_OUT_small_chain)/obj/sim
TOP_SIM_large_chain := $(TOP_OUT_large_chain)/obj/sim
TOP_ANTENNAS_small_chain := 1
TOP_ANTENNAS_large_chain := 2
TOP_OUT := $(TOP_OUT_small)
TOP_SIM := $(TOP_SIM_small)

# Model name, file list, extra Verilator flags. The chain models add the connection probes.
define top_model_rule
$$(TOP_SIM_$(1)): $$(TOP_TB) $$(TOP_TB_INC) $$(filter %.sv,$$(shell cat rtl/hfs_$(2).f 2>/dev/null)) rtl/hfs_$(2).f
	@echo "building the $(1) top-level model (log $$(TOP_OUT_$(1))/build.log)"
	@+dv/bin/build_model $$(TOP_OUT_$(1)) tb_top "$$(vl_make)" $$(VERILATOR) $$(VL_SIM_FLAGS) $(3) \
	  -Idv/top -f rtl/hfs_$(2).f $$(TOP_TB) --timescale 1ps/1ps || \
	  { tail -n 30 $$(TOP_OUT_$(1))/build.log; exit 1; }
endef
$(eval $(call top_model_rule,small,small,))
$(eval $(call top_model_rule,large,large,))
$(eval $(call top_model_rule,small_chain,small,+define+HFS_TOP_LINKS))
$(eval $(call top_model_rule,large_chain,large,+define+HFS_TOP_LINKS))

$(TOP_EVAL): dv/top/top_eval.c $(MODEL_LIB) $(MODEL_HDR)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -Idv/model -o $@ $(filter %.c,$^) -lm

# Parallel tests share a model, so each build is serialized on its own lock
top_build_on = mkdir -p $(TOP_OUT_$(1)) && flock $(TOP_OUT_$(1))/build.lock \
  $(MAKE) --no-print-directory $(TOP_SIM_$(1)) $(TOP_EVAL) $(MODEL_TOOLS)
TOP_BUILD = $(call top_build_on,small)
TOP_BUILD_LARGE = $(call top_build_on,large)

# Stimulus scaled by 2^11 above the 12-bit grid, so the tuner model sees it unquantized
TOP_GEN_FLAGS := --bits 24 --rms 1048576 --lead 1000

# Run one seed on a build: build, name, run directory, generator flags, plusargs.
# The generator writes one stimulus column pair per antenna of that build, and the register
# map with the access of every word goes beside it.
top_run_on = rm -rf $(3)/gen $(3)/eq $(3)/rsmp $(3)/fft $(3)/top_*.txt && mkdir -p $(3)/gen $(3)/eq $(3)/rsmp $(3)/fft && \
  $(MODEL_OUT)/hfs_gen --out $(3)/gen $(TOP_GEN_FLAGS) --antennas $(TOP_ANTENNAS_$(1)) $(4) >$(3)/gen.log 2>&1 && \
  $(PYTHON) $(CURDIR)/dv/top/reset_values.py $(CURDIR)/sw/regmap.yaml $(3)/reset_values.txt \
    $(3)/field_limits.txt && \
  cd $(3) && $(abspath $(TOP_SIM_$(1))) $(VL_SIM_RUN) +gen=gen $(5)
top_run = $(call top_run_on,small,$(1),$(2),$(3),$(4))
top_run_large = $(call top_run_on,large,$(1),$(2),$(3),$(4))

TOP_AWGN := --head 420 --phases const

$(eval $(call hfs_cmd_test,top_smoke,$(TOP_BUILD),\
  $(call top_run,top_smoke,$(BUILD)/top_smoke,$(TOP_AWGN) --frames 16 --seed 21 --snr 25,\
    +test=smoke +seed=21 +frames=3 +max_frames=16)))

$(eval $(call hfs_cmd_test,top_mer,$(TOP_BUILD),\
  $(call top_run,top_mer,$(BUILD)/top_mer,$(TOP_AWGN) --frames 22 --seed 23 --snr 25,\
    +test=mer +seed=23 +frames=8 +max_frames=22) && \
  cd $(CURDIR) && $(MODEL_OUT)/hfs_ref $(BUILD)/top_mer/gen --margin 20 --taps 32 --threshold 8 \
    --avg-shift 0 --first-frame 1 >$(BUILD)/top_mer/ref.txt && \
  $(TOP_EVAL) mer $(BUILD)/top_mer 8))

# The stimulus of top_mer with the blind IQ correction on, first with no imbalance to correct and
# then with 3 % and 3 degrees, both against the double model of the clean stimulus, and the
# imbalance once more on seed 29. The hold of the loop must cover every head with its margin.
top_mer_iq_on = $(call top_run,$(1),$(BUILD)/$(1),$(TOP_AWGN) --frames 22 --seed $(3) --snr 25,\
    +test=mer +seed=$(3) +frames=8 +max_frames=22 +iq_enable=1 +iq_hold_log $(2)) && \
  cd $(CURDIR) && $(MODEL_OUT)/hfs_ref $(BUILD)/$(1)/gen --margin 20 --taps 32 --threshold 8 \
    --avg-shift 0 --first-frame 1 >$(BUILD)/$(1)/ref.txt && \
  $(TOP_EVAL) iqhold $(BUILD)/$(1) $(TOP_IQ_HOLD_MARGIN) 12 && $(TOP_EVAL) mer $(BUILD)/$(1) 8
TOP_IQ_HOLD_MARGIN := 7

TOP_IQ_IMBALANCE := +iq_gain_db=0.257 +iq_phase_deg=3

$(eval $(call hfs_cmd_test,top_mer_iq,$(TOP_BUILD),$(call top_mer_iq_on,top_mer_iq,,23)))
$(eval $(call hfs_cmd_test,top_mer_iq_imbalance,$(TOP_BUILD),\
  $(call top_mer_iq_on,top_mer_iq_imbalance,$(TOP_IQ_IMBALANCE),23)))
$(eval $(call hfs_cmd_test,top_mer_iq_imbalance_s29,$(TOP_BUILD),\
  $(call top_mer_iq_on,top_mer_iq_imbalance_s29,$(TOP_IQ_IMBALANCE),29)))

$(eval $(call hfs_cmd_test,top_cfo,$(TOP_BUILD),\
  $(call top_run,top_cfo,$(BUILD)/top_cfo,$(TOP_AWGN) --frames 30 --seed 24 --snr 20 \
    --cfo 200000 --sco 50,+test=cfo +seed=24 +frames=15 +max_frames=30) && \
  cd $(CURDIR) && $(TOP_EVAL) cfo $(BUILD)/top_cfo 16))

# Twenty seeds, each a job of its own with its own head position and sampling phase, and the
# double model of its stimulus for the decision limit of every delivered frame: run directory,
# tap count
TOP_ACQ_SEEDS := $(shell seq 101 120)
TOP_ACQ_PLACE := --lead \$$$$((1000 + @ * 397 % 4200)) --timing 0.\$$$$((@ % 10))
top_acq_ref = $(abspath $(MODEL_OUT))/hfs_ref $(1)/gen --margin 20 --taps $(2) --threshold 8 \
  --avg-shift 0 --first-frame 1 >$(1)/ref.txt 2>$(1)/ref.log
$(eval $(call hfs_joined_test,top_acq,$(TOP_BUILD),$(TOP_EVAL) acq $(BUILD)/top_acq $(TOP_ACQ_SEEDS)))
$(eval $(call hfs_test_part,top_acq,$(TOP_ACQ_SEEDS),xargs -I@ sh -c '$(call top_run,top_acq,\
    $(abspath $(BUILD))/top_acq/seed@,$(TOP_AWGN) --frames 14 --seed @ --snr 20 --cfo 200000 \
    --sco 50 $(TOP_ACQ_PLACE),+test=acq +seed=@ +max_frames=14) >$(abspath $(BUILD))/top_acq/seed@.log 2>&1; \
    $(call top_acq_ref,$(abspath $(BUILD))/top_acq/seed@,$(TOP_TAPS_small)); true'))

$(eval $(call hfs_cmd_test,top_stall,$(TOP_BUILD),\
  $(call top_run,top_stall,$(BUILD)/top_stall,$(TOP_AWGN) --frames 32 --seed 25 --snr 25,\
    +test=stall +seed=25 +max_frames=32 +probe) && \
  cd $(CURDIR) && $(TOP_EVAL) stream $(BUILD)/top_stall))

# Frames on both sides of a reset against the generated frames and the double model: run
# directory, tap count
top_reset_frames = cd $(CURDIR) && $(MODEL_OUT)/hfs_ref $(1)/gen --margin 20 --taps $(2) \
  --threshold 8 --avg-shift 0 --first-frame 1 >$(1)/ref.txt && $(TOP_EVAL) reset $(1)

$(eval $(call hfs_cmd_test,top_reset_adc,$(TOP_BUILD),\
  $(call top_run,top_reset_adc,$(BUILD)/top_reset_adc,$(TOP_AWGN) --frames 30 --seed 26 --snr 25,\
    +test=reset_adc +seed=26 +max_frames=30 +probe) && \
  $(call top_reset_frames,$(BUILD)/top_reset_adc,32)))

$(eval $(call hfs_cmd_test,top_reset_core,$(TOP_BUILD),\
  $(call top_run,top_reset_core,$(BUILD)/top_reset_core,$(TOP_AWGN) --frames 30 --seed 27 \
    --snr 25,+test=reset_core +seed=27 +max_frames=30) && \
  $(call top_reset_frames,$(BUILD)/top_reset_core,32)))

# The parent make builds the model tools first, so the serialized build above finds them current
TOP_TESTS := top_smoke top_mer top_cfo top_acq top_stall top_reset_adc top_reset_core
$(addprefix $(BUILD)/results/,$(addsuffix .res,$(TOP_TESTS))): $(MODEL_TOOLS)
$(addprefix $(BUILD)/results/,$(addsuffix .res,top_mer_iq top_mer_iq_imbalance \
  top_mer_iq_imbalance_s29)): $(MODEL_TOOLS)

# Further top-level test groups, each in its own file beside this one
include $(sort $(filter-out dv/top/unit.mk,$(wildcard dv/top/*.mk)))

# The models build as jobs of their own, and a top-level test starts only when the model
# that its build command names is built, so no test slot sits waiting on a model lock.
# The small-build tests need not wait for the larger models either.
TOP_MODELS := small large small_chain large_chain
.PHONY: top-models
top-models: $(foreach model,$(TOP_MODELS),$(TOP_SIM_$(model))) $(TOP_EVAL) $(MODEL_TOOLS)

top_models_of = $(strip $(foreach model,$(TOP_MODELS),\
  $(if $(findstring $(TOP_SIM_$(model)) ,$(TEST_BUILD_$(1)) ),$(TOP_SIM_$(model)))))
$(foreach test,$(filter top_%,$(TESTS)),$(eval $(BUILD)/results/$(test).res \
  $(addprefix $(BUILD)/results/,$(addsuffix .res,$(TEST_PARTS_$(test)))): \
  | $(or $(call top_models_of,$(test)),top-models) $(TOP_EVAL) $(MODEL_TOOLS)))
