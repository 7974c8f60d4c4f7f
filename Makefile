# hornfels-demod build, lint, elaboration and tests

BUILD ?= build
NPROC := $(shell nproc)
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
PYTHON ?= /usr/bin/python3
export TMPDIR ?= /tmp

BUILDS := small large
HFS_PKG := rtl/hfs_pkg.sv
SV_SOURCES = $(sort $(wildcard rtl/*.sv rtl/*/*.sv dv/*/*.sv dv/*.sv))

# Testbench builds: assertions on, unknown bits randomized, C at -O2
VL_SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --build-jobs 2 -O2 -CFLAGS -O2 -CFLAGS -std=gnu11 -Irtl
VL_SIM_RUN := +verilator+rand+reset+2

TESTS :=

# Verilator test: name, top module, sources, extra Verilator flags, run arguments,
# prepare command, check command (both run from the repository root), prerequisites.
# The simulation runs in $(BUILD)/<name>.
define hfs_sim_test
TESTS += $(1)
.PHONY: test-$(1)
test-$(1): $(BUILD)/results/$(1).res
	@cat $$<
$(BUILD)/results/$(1).res: FORCE $(8)
	@HFS_BUILD_CMD="rm -rf $(BUILD)/$(1)/obj && $(VERILATOR) $(VL_SIM_FLAGS) $(4) --top-module $(2) -Mdir $(BUILD)/$(1)/obj -o sim $(3)" \
	 HFS_PRE_CMD="$(6)" \
	 HFS_RUN_CMD="cd $(BUILD)/$(1) && obj/sim $(VL_SIM_RUN) $(5)" \
	 HFS_POST_CMD="$(7)" \
	 dv/bin/run_test $(1) $(BUILD)/$(1) $$@
endef

# Command test: name, build command, run command
define hfs_cmd_test
TESTS += $(1)
.PHONY: test-$(1)
test-$(1): $(BUILD)/results/$(1).res
	@cat $$<
$(BUILD)/results/$(1).res: FORCE
	@HFS_BUILD_CMD="$(2)" HFS_RUN_CMD="$(3)" dv/bin/run_test $(1) $(BUILD)/$(1) $$@
endef

-include $(sort $(wildcard dv/*/unit.mk))

.PHONY: all lint test elab mutants FORCE lint-format format clean

# lint-<build> and elab-<build> are pattern rules, so they stay off the .PHONY list
all: lint test elab

# Lint: Verilator -Wall and slang on each build, then the format check
lint: $(addprefix lint-,$(BUILDS)) lint-format

lint-%: FORCE
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f rtl/hfs_$*.f --top-module hfs_top
	$(SLANG) --quiet --top hfs_top -f rtl/hfs_$*.f

lint-format:
	@status=0; for file in $(SV_SOURCES); do \
	  $(VERIBLE_FORMAT) --flagfile=.verible-format --verify $$file >/dev/null 2>&1 || \
	    { echo "not formatted: $$file"; status=1; }; \
	done; exit $$status

format:
	$(VERIBLE_FORMAT) --flagfile=.verible-format --inplace $(SV_SOURCES)

# Elaboration: no unintended latch, loop, undriven or multiply driven net
elab: $(addprefix elab-,$(BUILDS))

elab-%: FORCE
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl -- $* rtl/hfs_$*.f

# Tests, in parallel; a listed known failure does not fail the run
test:
	@rm -rf $(BUILD)/results
	@$(MAKE) --no-print-directory -k -j$(NPROC) $(addprefix $(BUILD)/results/,$(TESTS:=.res)) || true
	@dv/bin/summarize $(BUILD)/results dv/known_failures.txt $(TESTS)

# Planted faults: each row of dv/mutants/mutants.tsv is applied to a copy and run
# against its test; every fault must be killed or waived with a reason
mutants:
	$(PYTHON) scripts/mutants.py run --build $(abspath $(BUILD)) --jobs $(NPROC)

clean:
	rm -rf $(BUILD)
