# Synthesis and timing of every unit on ASAP7 (make synth, outside make test)

FLOW_HOME ?= /opt/orfs/flow
NUM_CORES ?= $(NPROC)
SYNTH_UNITS ?= hfs_fe hfs_rsmp hfs_corr hfs_acq hfs_trk hfs_chest hfs_pnr hfs_fft hfs_eq \
  hfs_sched hfs_regs hfs_top
HFS_BUILD ?= large
SYNTH_DIR := $(BUILD)/synth$(if $(filter small,$(HFS_BUILD)),-small)
SYNTH_FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) \
  HFS_BUILD=$(HFS_BUILD) NUM_CORES=$(NUM_CORES)

# hfs_top is timed over the netlists of its units
TOP_UNITS := hfs_fe hfs_rsmp hfs_corr hfs_acq hfs_trk hfs_chest hfs_pnr hfs_fft hfs_eq hfs_sched \
  hfs_regs
unit_netlist = $(abspath $(SYNTH_DIR))/$(1)/results/asap7/$(1)/base/1_2_yosys.v

.PHONY: synth synth-summary $(addprefix synth-,$(SYNTH_UNITS) $(SYNTH_PARTS))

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

# Sub-units of the units too large to lay out whole. Each is synthesized as its
# own top (make synth-hfs_corr_lanes) and takes the build's configuration,
# except hfs_chest_lane, whose tap count defaults to that of the large build.
SYNTH_PARTS ?= hfs_rsmp_mf hfs_corr_lanes hfs_chest_lane hfs_regs_commit hfs_regs_snap \
  hfs_fft_kernel7 hfs_fft_kernel5 hfs_acq_echo hfs_acq_lock hfs_acq_peak
SYNTH_TARGETS := $(sort $(filter-out hfs_top,$(SYNTH_UNITS)) $(SYNTH_PARTS))

$(foreach unit,$(SYNTH_TARGETS),$(eval $(call hfs_synth_unit,$(unit))))

# The top's own logic is synthesized with every unit as a black box, and
# OpenSTA links it with the unit netlists already in $(SYNTH_DIR). A unit
# without a netlist is synthesized first.
synth-hfs_top:
	@for unit in $(TOP_UNITS); do \
	  test -f $(call unit_netlist,$$unit) || $(MAKE) --no-print-directory synth-$$unit || exit 1; \
	done
	@rm -rf $(SYNTH_DIR)/hfs_top
	@mkdir -p $(SYNTH_DIR)/hfs_top
	@echo "synth hfs_top"
	@$(SYNTH_FLOW) UNIT=hfs_top HFS_BLACKBOX_UNITS="$(TOP_UNITS)" \
	  WORK_HOME=$(abspath $(SYNTH_DIR)/hfs_top) $(call unit_netlist,hfs_top) \
	  >$(SYNTH_DIR)/hfs_top/synth.log 2>&1 || \
	  { echo "synth hfs_top: synthesis failed, see $(SYNTH_DIR)/hfs_top/synth.log"; exit 1; }
	@HFS_STA_DIR=$(abspath $(SYNTH_DIR)/hfs_top) \
	  HFS_UNIT_NETLISTS="$(foreach unit,$(TOP_UNITS),$(call unit_netlist,$(unit)))" \
	  $(SYNTH_FLOW) UNIT=hfs_top HFS_BLACKBOX_UNITS="$(TOP_UNITS)" \
	  WORK_HOME=$(abspath $(SYNTH_DIR)/hfs_top) RUN_SCRIPT=$(abspath dv/synth/sta.tcl) run \
	  >$(SYNTH_DIR)/hfs_top/sta.log 2>&1 || \
	  { echo "synth hfs_top: timing failed, see $(SYNTH_DIR)/hfs_top/sta.log"; exit 1; }
	@$(PYTHON) dv/synth/summarize.py --output summary-hfs_top.txt $(SYNTH_DIR) hfs_top

# Layout of each unit by the stock flow (make pnr, outside make test). Units past
# about 40,000 cells do not fit this machine and are listed as sub-units instead.
PNR_UNITS ?= hfs_fe hfs_pnr hfs_trk hfs_sched
PNR_DIR := $(BUILD)/pnr$(if $(filter small,$(HFS_BUILD)),-small)

.PHONY: pnr pnr-summary $(addprefix pnr-,$(PNR_UNITS) $(SYNTH_PARTS))

pnr:
	@mkdir -p $(PNR_DIR)
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit; \
	done; \
	$(PYTHON) dv/synth/pnr_summary.py $(PNR_DIR) $(PNR_UNITS)

pnr-summary:
	@$(PYTHON) dv/synth/pnr_summary.py $(PNR_DIR) $(PNR_UNITS)

define hfs_pnr_unit
pnr-$(1):
	@rm -rf $(PNR_DIR)/$(1)
	@mkdir -p $(PNR_DIR)/$(1)
	@echo "pnr $(1)"
	@$(SYNTH_FLOW) UNIT=$(1) WORK_HOME=$(abspath $(PNR_DIR)/$(1)) >$(PNR_DIR)/$(1)/flow.log 2>&1 || \
	  { echo "pnr $(1): flow failed, see $(PNR_DIR)/$(1)/flow.log"; exit 1; }
	@HFS_PNR_DIR=$(abspath $(PNR_DIR)/$(1)) $(SYNTH_FLOW) UNIT=$(1) \
	  WORK_HOME=$(abspath $(PNR_DIR)/$(1)) RUN_SCRIPT=$(abspath dv/synth/pnr_sta.tcl) run \
	  >$(PNR_DIR)/$(1)/pnr_sta.log 2>&1 || \
	  { echo "pnr $(1): timing failed, see $(PNR_DIR)/$(1)/pnr_sta.log"; exit 1; }
endef

$(foreach unit,$(sort $(PNR_UNITS) $(SYNTH_PARTS)),$(eval $(call hfs_pnr_unit,$(unit))))
