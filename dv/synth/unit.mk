# Synthesis and timing of every unit on ASAP7 (make synth, outside make test)

FLOW_HOME ?= /opt/orfs/flow
NUM_CORES ?= $(NPROC)
SYNTH_UNITS ?= hfs_fe hfs_rsmp hfs_corr hfs_acq hfs_trk hfs_chest hfs_pnr hfs_fft hfs_eq \
  hfs_sched hfs_regs hfs_top
HFS_BUILD ?= large
SYNTH_DIR := $(BUILD)/synth$(if $(filter small,$(HFS_BUILD)),-small)
SYNTH_FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) \
  HFS_BUILD=$(HFS_BUILD) NUM_CORES=$(NUM_CORES)

.PHONY: synth synth-summary $(addprefix synth-,$(SYNTH_UNITS))

# Units run one at a time to keep memory in bounds. A failed unit does not stop
# the others, and the summary step decides the exit status.
synth:
	@mkdir -p $(SYNTH_DIR)
	@for unit in $(SYNTH_UNITS); do \
	  $(MAKE) --no-print-directory synth-$$unit; \
	done; \
	$(PYTHON) dv/synth/summarize.py $(SYNTH_DIR) $(SYNTH_UNITS)

# Summary of the units already in $(SYNTH_DIR), without running them again
synth-summary:
	@$(PYTHON) dv/synth/summarize.py $(SYNTH_DIR) $(SYNTH_UNITS)

define hfs_synth_unit
synth-$(1):
	@rm -rf $(SYNTH_DIR)/$(1)
	@mkdir -p $(SYNTH_DIR)/$(1)
	@echo "synth $(1)"
	@$(SYNTH_FLOW) UNIT=$(1) WORK_HOME=$(abspath $(SYNTH_DIR)/$(1)) synth \
	  >$(SYNTH_DIR)/$(1)/synth.log 2>&1 || \
	  { echo "synth $(1): synthesis failed, see $(SYNTH_DIR)/$(1)/synth.log"; exit 1; }
	@HFS_STA_DIR=$(abspath $(SYNTH_DIR)/$(1)) $(SYNTH_FLOW) UNIT=$(1) \
	  WORK_HOME=$(abspath $(SYNTH_DIR)/$(1)) RUN_SCRIPT=$(abspath dv/synth/sta.tcl) run \
	  >$(SYNTH_DIR)/$(1)/sta.log 2>&1 || \
	  { echo "synth $(1): timing failed, see $(SYNTH_DIR)/$(1)/sta.log"; exit 1; }
endef

$(foreach unit,$(SYNTH_UNITS),$(eval $(call hfs_synth_unit,$(unit))))
