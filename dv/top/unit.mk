# Top-level tests: one Verilator model of the small build serves every test
TOP_OUT := $(BUILD)/top_model
TOP_SIM := $(TOP_OUT)/obj/sim
TOP_EVAL := $(TOP_OUT)/top_eval
TOP_TB := dv/top/top_tb_pkg.sv dv/top/top_probes.sv dv/top/tb_top.sv
TOP_TB_INC := $(wildcard dv/top/*.svh)
TOP_RTL := $(shell cat rtl/hfs_small.f 2>/dev/null)

$(TOP_SIM): $(TOP_TB) $(TOP_TB_INC) $(TOP_RTL) rtl/hfs_small.f
	$(VERILATOR) $(VL_SIM_FLAGS) -Idv/top -f rtl/hfs_small.f $(TOP_TB) --top-module tb_top --timescale 1ps/1ps \
	  -Mdir $(TOP_OUT)/obj -o sim

$(TOP_EVAL): dv/top/top_eval.c $(MODEL_LIB) $(MODEL_HDR)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -Idv/model -o $@ $(filter %.c,$^) -lm

# Parallel tests share the model, so its build is serialized
TOP_BUILD = mkdir -p $(TOP_OUT) && flock $(TOP_OUT)/build.lock \
  $(MAKE) --no-print-directory $(TOP_SIM) $(TOP_EVAL) $(MODEL_TOOLS)

# Stimulus scaled by 2^11 above the 12-bit grid, so the tuner model sees it unquantized
TOP_GEN_FLAGS := --bits 24 --rms 1048576 --lead 1000

# Run one seed: name, run directory, generator flags, plusargs
top_run = rm -rf $(2)/gen $(2)/eq $(2)/rsmp $(2)/fft $(2)/top_*.txt && mkdir -p $(2)/gen $(2)/eq $(2)/rsmp $(2)/fft && \
  $(MODEL_OUT)/hfs_gen --out $(2)/gen $(TOP_GEN_FLAGS) $(3) >$(2)/gen.log 2>&1 && \
  cd $(2) && $(CURDIR)/$(TOP_SIM) $(VL_SIM_RUN) +gen=gen $(4)

TOP_AWGN := --head 420 --phases const

$(eval $(call hfs_cmd_test,top_smoke,$(TOP_BUILD),\
  $(call top_run,top_smoke,$(BUILD)/top_smoke,$(TOP_AWGN) --frames 16 --seed 21 --snr 25,\
    +test=smoke +seed=21 +frames=3 +max_frames=16)))

$(eval $(call hfs_cmd_test,top_bittrue,$(TOP_BUILD),\
  $(call top_run,top_bittrue,$(BUILD)/top_bittrue,$(TOP_AWGN) --frames 16 --seed 22 --snr 25,\
    +test=bittrue +seed=22 +frames=3 +max_frames=16 +probe) && \
  cd $(CURDIR) && $(MODEL_OUT)/hfs_check rsmp $(BUILD)/top_bittrue/rsmp && \
  $(MODEL_OUT)/hfs_check fft $(BUILD)/top_bittrue/fft && \
  $(MODEL_OUT)/hfs_check eq $(BUILD)/top_bittrue/eq && \
  $(TOP_EVAL) stream $(BUILD)/top_bittrue))

$(eval $(call hfs_cmd_test,top_mer,$(TOP_BUILD),\
  $(call top_run,top_mer,$(BUILD)/top_mer,$(TOP_AWGN) --frames 22 --seed 23 --snr 25,\
    +test=mer +seed=23 +frames=8 +max_frames=22) && \
  cd $(CURDIR) && $(MODEL_OUT)/hfs_ref $(BUILD)/top_mer/gen --margin 20 --taps 32 --threshold 8 \
    --avg-shift 0 --first-frame 1 >$(BUILD)/top_mer/ref.txt && \
  $(TOP_EVAL) mer $(BUILD)/top_mer 8))

$(eval $(call hfs_cmd_test,top_cfo,$(TOP_BUILD),\
  $(call top_run,top_cfo,$(BUILD)/top_cfo,$(TOP_AWGN) --frames 30 --seed 24 --snr 20 \
    --cfo 200000 --sco 50,+test=cfo +seed=24 +frames=15 +max_frames=30) && \
  cd $(CURDIR) && $(TOP_EVAL) cfo $(BUILD)/top_cfo 16))

# Twenty seeds on every core, each with its own head position and sampling phase
TOP_ACQ_SEEDS := $(shell seq 101 120)
TOP_ACQ_PLACE := --lead \$$$$((1000 + @ * 397 % 4200)) --timing 0.\$$$$((@ % 10))
$(eval $(call hfs_cmd_test,top_acq,$(TOP_BUILD),\
  printf '%s\n' $(TOP_ACQ_SEEDS) | xargs -P $(NPROC) -I@ sh -c '$(call top_run,top_acq,\
    $(CURDIR)/$(BUILD)/top_acq/seed@,$(TOP_AWGN) --frames 14 --seed @ --snr 20 --cfo 200000 \
    --sco 50 $(TOP_ACQ_PLACE),+test=acq +seed=@ +max_frames=14) >$(CURDIR)/$(BUILD)/top_acq/seed@.log 2>&1; true' && \
  $(TOP_EVAL) acq $(BUILD)/top_acq $(TOP_ACQ_SEEDS)))

$(eval $(call hfs_cmd_test,top_stall,$(TOP_BUILD),\
  $(call top_run,top_stall,$(BUILD)/top_stall,$(TOP_AWGN) --frames 32 --seed 25 --snr 25,\
    +test=stall +seed=25 +max_frames=32 +probe) && \
  cd $(CURDIR) && $(TOP_EVAL) stream $(BUILD)/top_stall))

$(eval $(call hfs_cmd_test,top_reset_adc,$(TOP_BUILD),\
  $(call top_run,top_reset_adc,$(BUILD)/top_reset_adc,$(TOP_AWGN) --frames 30 --seed 26 --snr 25,\
    +test=reset_adc +seed=26 +max_frames=30)))

$(eval $(call hfs_cmd_test,top_reset_core,$(TOP_BUILD),\
  $(call top_run,top_reset_core,$(BUILD)/top_reset_core,$(TOP_AWGN) --frames 30 --seed 27 \
    --snr 25,+test=reset_core +seed=27 +max_frames=30)))

# The parent make builds the model tools first, so the serialized build above finds them current
TOP_TESTS := top_smoke top_bittrue top_mer top_cfo top_acq top_stall top_reset_adc top_reset_core
$(addprefix $(BUILD)/results/,$(addsuffix .res,$(TOP_TESTS))): $(MODEL_TOOLS)

# Further top-level test groups, each in its own file beside this one
include $(sort $(filter-out dv/top/unit.mk,$(wildcard dv/top/*.mk)))
