# Synthesis and timing of every unit on ASAP7 (make synth, outside make test)

FLOW_HOME ?= /opt/orfs/flow
NUM_CORES ?= $(NPROC)
SYNTH_UNITS ?= hfs_fe hfs_fe_hold hfs_rsmp hfs_corr hfs_acq hfs_trk hfs_chest hfs_pnr hfs_fft hfs_eq \
  hfs_sched hfs_regs hfs_top
HFS_BUILD ?= large
SYNTH_DIR := $(BUILD)/synth$(if $(filter small,$(HFS_BUILD)),-small)
SYNTH_FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) \
  HFS_BUILD=$(HFS_BUILD) NUM_CORES=$(NUM_CORES)

# hfs_top is timed over the netlists of its units
TOP_UNITS := hfs_fe hfs_rsmp hfs_corr hfs_acq hfs_trk hfs_chest hfs_pnr hfs_fft hfs_eq hfs_sched \
  hfs_regs
unit_netlist = $(abspath $(SYNTH_DIR))/$(1)/results/asap7/$(1)/base/1_2_yosys.v

# Sub-units of the units too large to lay out whole. Each is synthesized as its
# own top (make synth-hfs_corr_lanes) and takes the build's configuration,
# except hfs_chest_lane, whose tap count defaults to that of the large build.
# hfs_sched_taps is no such split. Its tap port drives macro pins as in
# hfs_sched, and it is laid out for that hold path.
SYNTH_PARTS ?= hfs_rsmp_mf hfs_corr_lanes hfs_chest_lane hfs_regs_commit hfs_regs_snap \
  hfs_fft_kernel7 hfs_fft_kernel5 hfs_acq_echo hfs_acq_lock hfs_acq_peak hfs_sched_taps \
  hfs_trk_timing hfs_trk_carrier hfs_trk_intake hfs_trk_engine
SYNTH_TARGETS := $(sort $(filter-out hfs_top,$(SYNTH_UNITS)) $(SYNTH_PARTS))

# Remainder of a unit with its sub-units as black boxes (make synth-hfs_acq-rest).
# The run lands in $(SYNTH_DIR)/<unit>-rest, and OpenSTA times the unit over
# the sub-unit netlists, which are synthesized first where missing. A sub-unit
# netlist is built from the sub-unit's default parameters, so the remainder of
# hfs_chest is only linked correctly in the large build.
REST_PARTS_hfs_corr := hfs_corr_lanes
REST_PARTS_hfs_rsmp := hfs_rsmp_mf
REST_PARTS_hfs_chest := hfs_chest_lane
REST_PARTS_hfs_regs := hfs_regs_commit hfs_regs_snap
REST_PARTS_hfs_acq := hfs_acq_echo hfs_acq_lock hfs_acq_peak
REST_PARTS_hfs_fft := hfs_fft_kernel7 hfs_fft_kernel5
REST_PARTS_hfs_trk := hfs_trk_timing hfs_trk_carrier hfs_trk_intake hfs_trk_engine
REST_UNITS := hfs_corr hfs_rsmp hfs_chest hfs_regs hfs_acq hfs_fft hfs_trk
REST_TARGETS := $(addsuffix -rest,$(REST_UNITS))

.PHONY: synth synth-summary $(addprefix synth-,$(SYNTH_TARGETS) hfs_top $(REST_TARGETS)) \
  $(addprefix sta-,$(SYNTH_TARGETS) hfs_top $(REST_TARGETS))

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

# Timing step: run folder, design, black-boxed modules. The netlist does not
# depend on the constraints, so the constraint file is copied in again and
# make sta-<name> can time an existing netlist after a constraint change.
define hfs_sta_step
	@test -f $(abspath $(SYNTH_DIR))/$(1)/results/asap7/$(2)/base/1_2_yosys.v || \
	  { echo "synth $(1): no netlist, run make synth-$(1) first"; exit 1; }
	@cp syn/constraints.sdc $(abspath $(SYNTH_DIR))/$(1)/results/asap7/$(2)/base/1_2_yosys.sdc
	@HFS_STA_DIR=$(abspath $(SYNTH_DIR)/$(1)) \
	  $(if $(3),HFS_UNIT_NETLISTS="$(foreach part,$(3),$(call unit_netlist,$(part)))") \
	  $(SYNTH_FLOW) UNIT=$(2) $(if $(3),HFS_BLACKBOX_UNITS="$(3)") \
	  WORK_HOME=$(abspath $(SYNTH_DIR)/$(1)) RUN_SCRIPT=$(abspath dv/synth/sta.tcl) run \
	  >$(SYNTH_DIR)/$(1)/sta.log 2>&1 || \
	  { echo "synth $(1): timing failed, see $(SYNTH_DIR)/$(1)/sta.log"; exit 1; }
endef

# Netlists of the black boxes, synthesized first where missing
define hfs_need_netlists
	@for part in $(1); do \
	  test -f $(abspath $(SYNTH_DIR))/$$$$part/results/asap7/$$$$part/base/1_2_yosys.v || \
	    $(MAKE) --no-print-directory synth-$$$$part || exit 1; \
	done
endef

define hfs_synth_unit
synth-$(1):
	@rm -rf $(SYNTH_DIR)/$(1)
	@mkdir -p $(SYNTH_DIR)/$(1)
	@echo "synth $(1)"
	@$(SYNTH_FLOW) UNIT=$(1) WORK_HOME=$(abspath $(SYNTH_DIR)/$(1)) synth \
	  >$(SYNTH_DIR)/$(1)/synth.log 2>&1 || \
	  { echo "synth $(1): synthesis failed, see $(SYNTH_DIR)/$(1)/synth.log"; exit 1; }
	$(call hfs_sta_step,$(1),$(1))

sta-$(1):
	$(call hfs_sta_step,$(1),$(1))
	@$(PYTHON) dv/synth/summarize.py --output summary-$(1).txt $(SYNTH_DIR) $(1)
endef

$(foreach unit,$(SYNTH_TARGETS),$(eval $(call hfs_synth_unit,$(unit))))

# The top's own logic, or a unit's remainder, is synthesized with its units or
# sub-units as black boxes, and OpenSTA links it with their netlists:
# name, design, black-boxed modules
define hfs_synth_boxed
synth-$(1):
	$(call hfs_need_netlists,$(3))
	@rm -rf $(SYNTH_DIR)/$(1)
	@mkdir -p $(SYNTH_DIR)/$(1)
	@echo "synth $(1)"
	@$(SYNTH_FLOW) UNIT=$(2) HFS_BLACKBOX_UNITS="$(3)" WORK_HOME=$(abspath $(SYNTH_DIR)/$(1)) \
	  $(abspath $(SYNTH_DIR))/$(1)/results/asap7/$(2)/base/1_2_yosys.v \
	  >$(SYNTH_DIR)/$(1)/synth.log 2>&1 || \
	  { echo "synth $(1): synthesis failed, see $(SYNTH_DIR)/$(1)/synth.log"; exit 1; }
	$(call hfs_sta_step,$(1),$(2),$(3))
	@$(PYTHON) dv/synth/summarize.py --output summary-$(1).txt $(SYNTH_DIR) $(1)

sta-$(1):
	$(call hfs_sta_step,$(1),$(2),$(3))
	@$(PYTHON) dv/synth/summarize.py --output summary-$(1).txt $(SYNTH_DIR) $(1)
endef

$(eval $(call hfs_synth_boxed,hfs_top,hfs_top,$(TOP_UNITS)))
$(foreach unit,$(REST_UNITS),$(eval $(call hfs_synth_boxed,$(unit)-rest,$(unit),$(REST_PARTS_$(unit)))))

# Layout of each unit by the stock flow (make pnr, outside make test). Units past
# about 40,000 cells do not fit this machine and are listed as sub-units instead.
PNR_UNITS ?= hfs_fe hfs_pnr hfs_trk hfs_sched
PNR_DIR := $(BUILD)/pnr$(if $(filter small,$(HFS_BUILD)),-small)

.PHONY: pnr pnr-summary $(addprefix pnr-,$(PNR_UNITS) $(SYNTH_PARTS)) \
  $(addprefix pnr-sta-,$(PNR_UNITS) $(SYNTH_PARTS)) $(addprefix pnr-grt-sta-,$(PNR_UNITS) $(SYNTH_PARTS))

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
	@$(PYTHON) dv/synth/pnr_summary.py $(PNR_DIR) $(1)
endef

# Timing of a routed unit again, with the current constraint file in place of
# the one the flow wrote (make pnr-sta-hfs_trk)
define hfs_pnr_sta
pnr-sta-$(1):
	@test -f $(abspath $(PNR_DIR))/$(1)/results/asap7/$(1)/base/6_final.odb || \
	  { echo "pnr $(1): no routed design, run make pnr-$(1) first"; exit 1; }
	@cp syn/constraints.sdc $(abspath $(PNR_DIR))/$(1)/results/asap7/$(1)/base/6_retime.sdc
	@HFS_PNR_DIR=$(abspath $(PNR_DIR)/$(1)) HFS_PNR_SDC=6_retime.sdc $(SYNTH_FLOW) UNIT=$(1) \
	  WORK_HOME=$(abspath $(PNR_DIR)/$(1)) RUN_SCRIPT=$(abspath dv/synth/pnr_sta.tcl) run \
	  >$(PNR_DIR)/$(1)/pnr_sta.log 2>&1 || \
	  { echo "pnr $(1): timing failed, see $(PNR_DIR)/$(1)/pnr_sta.log"; exit 1; }
	@$(PYTHON) dv/synth/pnr_summary.py $(PNR_DIR) $(1)
endef

# Timing of a layout whose detailed routing did not end, on its global routes
# (make pnr-grt-sta-hfs_sched). The reports land in the grt folder of the unit,
# and the target fails on negative slack only, because nothing is routed yet.
define hfs_pnr_grt_sta
pnr-grt-sta-$(1):
	@test -f $(abspath $(PNR_DIR))/$(1)/results/asap7/$(1)/base/5_1_grt.odb || \
	  { echo "pnr $(1): no global route, run make pnr-$(1) first"; exit 1; }
	@mkdir -p $(PNR_DIR)/$(1)/grt
	@HFS_PNR_DIR=$(abspath $(PNR_DIR)/$(1)/grt) HFS_PNR_STAGE=grt $(SYNTH_FLOW) UNIT=$(1) \
	  WORK_HOME=$(abspath $(PNR_DIR)/$(1)) RUN_SCRIPT=$(abspath dv/synth/pnr_sta.tcl) run \
	  >$(PNR_DIR)/$(1)/grt/pnr_sta.log 2>&1 || \
	  { echo "pnr $(1): timing failed, see $(PNR_DIR)/$(1)/grt/pnr_sta.log"; exit 1; }
	@$(PYTHON) dv/synth/pnr_summary.py --global-route $(PNR_DIR)/$(1)/grt
endef

$(foreach unit,$(sort $(PNR_UNITS) $(SYNTH_PARTS)),$(eval $(call hfs_pnr_unit,$(unit))))
$(foreach unit,$(sort $(PNR_UNITS) $(SYNTH_PARTS)),$(eval $(call hfs_pnr_sta,$(unit))))
$(foreach unit,$(sort $(PNR_UNITS) $(SYNTH_PARTS)),$(eval $(call hfs_pnr_grt_sta,$(unit))))
