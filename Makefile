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
SV_SOURCES = $(sort $(wildcard rtl/*.sv rtl/*/*.sv dv/*/*.sv dv/*.sv dv/common/*_pkg.svh))

# Testbench builds: assertions on, unknown bits randomized, shared harness in dv/common
VL_SIM_FLAGS := --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -O2 -CFLAGS -std=gnu11 -Irtl -Idv/common
VL_SIM_RUN := +verilator+rand+reset+2

# COVERAGE=1 adds line, branch and covergroup points to every model; each run writes
# coverage.dat in its own folder. A coverage model runs slower, and a test cut off by its
# time limit writes no points, so the limit of every step is three hours there.
COVERAGE ?= 0
ifeq ($(COVERAGE),1)
VL_SIM_FLAGS += --coverage-line --coverage-user dv/coverage/coverage.vlt
export HFS_TIMEOUT ?= 10800
endif

# Model C++ at -O2, except the setup code that runs once
VL_CXX_FLAGS := OPT_FAST=-O2 OPT_GLOBAL=-O2 OPT_SLOW=-O0

# Model objects go through ccache where it is installed. A planted fault changes one or two
# files of its model, so its copy compiles only those and takes the rest from the cache that
# the models of the main build filled. The copies find that cache through CCACHE_DIR.
CCACHE := $(shell command -v ccache 2>/dev/null)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
VL_CXX_FLAGS += $(if $(CCACHE),OBJCACHE=$(CCACHE))

# A model compiles inside the job slots of a parallel make, or on MODEL_JOBS cores alone
MODEL_JOBS ?= 2
vl_make = $(MAKE) $(VL_CXX_FLAGS) $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(MODEL_JOBS))

TESTS :=

# Testbench model: top module, sources, extra Verilator flags. Tests that name the same
# top, sources and flags share one model in $(BUILD)/sim/<top>_<n>. A failed build is
# left in its status file, so that each of those tests reports it as its own. make test
# builds every model first and then runs the tests with HFS_MODELS_READY=1, which keeps
# the models it finds.
empty :=
space := $(empty) $(empty)
sim_signature = SIM_KEY_$(subst :,^,$(subst =,^,$(subst $(space),|,$(strip $(1) $(2) $(3)))))
HFS_MODELS_READY ?= 0
MODEL_FORCE := $(if $(filter 1,$(HFS_MODELS_READY)),,FORCE)
SIM_MODEL_STATUS :=

define hfs_sim_model
ifndef $(call sim_signature,$(1),$(2),$(3))
SIM_COUNT_$(1) += x
$(call sim_signature,$(1),$(2),$(3)) := $(1)_$$(words $$(SIM_COUNT_$(1)))
SIM_MODEL_STATUS += $(BUILD)/sim/$(1)_$$(words $$(SIM_COUNT_$(1)))/status
$(BUILD)/sim/$(1)_$$(words $$(SIM_COUNT_$(1)))/status: $(MODEL_FORCE)
	@+dv/bin/build_model $$(@D) $(1) "$$(vl_make)" $(VERILATOR) $(VL_SIM_FLAGS) $(3) $(2) || true
endif
endef

# Verilator test: name, top module, sources, extra Verilator flags, run arguments,
# prepare command, check command (both run from the repository root), prerequisites.
# The simulation runs in $(BUILD)/<name>.
define hfs_sim_test
TESTS += $(1)
$$(eval $$(call hfs_sim_model,$(2),$(3),$(4)))
SIM_MODEL_$(1) := $$($(call sim_signature,$(2),$(3),$(4)))
.PHONY: test-$(1)
test-$(1): $(BUILD)/results/$(1).res
	@cat $$<
$(BUILD)/results/$(1).res: FORCE $(BUILD)/sim/$$(SIM_MODEL_$(1))/status $(8)
	@HFS_BUILD_CMD="cat $(BUILD)/sim/$$(SIM_MODEL_$(1))/build.log; read rc seconds <$(BUILD)/sim/$$(SIM_MODEL_$(1))/status && exit \$$$$rc" \
	 HFS_PRE_CMD="$(6)" \
	 HFS_RUN_CMD="cd $(BUILD)/$(1) && $(abspath $(BUILD))/sim/$$(SIM_MODEL_$(1))/obj/sim $(VL_SIM_RUN) $(5)" \
	 HFS_POST_CMD="$(7)" \
	 dv/bin/run_test $(1) $(BUILD)/$(1) $$@
endef

# Command test: name, build command, run command
define hfs_cmd_test
TESTS += $(1)
TEST_BUILD_$(1) = $(2)
.PHONY: test-$(1)
test-$(1): $(BUILD)/results/$(1).res
	@cat $$<
$(BUILD)/results/$(1).res: FORCE
	@HFS_BUILD_CMD="$(2)" HFS_RUN_CMD="$(3)" dv/bin/run_test $(1) $(BUILD)/$(1) $$@
endef

# Test joined from separate jobs: name, build command, evaluation command. The jobs come
# from hfs_test_part, and the evaluation runs once every one of them has run to its end,
# so the test passes or fails as one. make test-<name> runs the jobs on every core.
JOINED_TESTS :=
TEST_PARTS :=

define hfs_joined_test
TESTS += $(1)
JOINED_TESTS += $(1)
TEST_BUILD_$(1) = $(2)
.PHONY: test-$(1)
test-$(1):
	@$$(MAKE) --no-print-directory -j$(NPROC) $(BUILD)/results/$(1).res
	@cat $(BUILD)/results/$(1).res
$(BUILD)/results/$(1).res: FORCE
	@HFS_PARTS="$$(addprefix $(BUILD)/results/,$$(addsuffix .res,$$(TEST_PARTS_$(1))))" \
	 HFS_BUILD_CMD="$(2)" HFS_RUN_CMD="$(3)" dv/bin/run_test $(1) $(BUILD)/$(1) $$@
endef

# Jobs of a joined test: test, job names, a command that reads the job name on its input.
# Job <name> of test <test> is scheduled as <test>.<name>, and its own log is
# $(BUILD)/<test>/<name>.job.log.
define hfs_test_part
TEST_PARTS_$(1) += $(addprefix $(1).,$(2))
TEST_PARTS += $(addprefix $(1).,$(2))
$(BUILD)/results/$(1).res: $(addprefix $(BUILD)/results/$(1).,$(addsuffix .res,$(2)))
$(addprefix $(BUILD)/results/$(1).,$(addsuffix .res,$(2))): $(BUILD)/results/$(1).%.res: FORCE
	@HFS_BUILD_CMD="$$(TEST_BUILD_$(1))" HFS_RUN_CMD="echo $$* | $(3)" \
	 dv/bin/run_part $(1).$$* $(BUILD)/$(1)/$$*.job.log $$@
endef

# Reference model archive for the DPI calls of the unit testbenches. The model is C99 with
# complex types, which the C++ compile of a Verilator model cannot take, so we compile it with
# the model compiler and pass the archive to the link. Each unit adds the models that link it
# to HFS_DPI_MODELS.
HFS_DPI := $(abspath $(BUILD))/model/dpi/libhfs_dpi.a
HFS_DPI_SOURCES = $(wildcard dv/model/hfs_dpi_*.c) $(MODEL_LIB)
HFS_DPI_MODELS :=

-include $(sort $(wildcard dv/*/unit.mk))

# A Verilator model does not link again when only a library has changed, so a new archive
# removes the linked models that use it.
$(addsuffix /status,$(HFS_DPI_MODELS)): $(HFS_DPI)

$(HFS_DPI): $(wildcard dv/model/*.c dv/model/*.h)
	@mkdir -p $(@D)
	cd $(@D) && $(MODEL_CC) $(MODEL_CFLAGS) -I$(abspath dv/model) \
	  -I$$($(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd \
	  -c $(abspath $(HFS_DPI_SOURCES))
	rm -f $@ $(addsuffix /obj/sim,$(HFS_DPI_MODELS))
	ar rcs $@ $(patsubst %.c,$(@D)/%.o,$(notdir $(HFS_DPI_SOURCES)))

# Every model that a test runs on. The unit models start from the longest build down, by the
# sim/<model> lines of dv/bin/durations.txt.
MODEL_ORDER = $(addprefix $(BUILD)/,$(addsuffix /status,$(shell dv/bin/schedule \
  dv/bin/durations.txt 0 $(patsubst $(BUILD)/%/status,%,$(SIM_MODEL_STATUS)))))

.PHONY: models
models: top-models $(MODEL_ORDER)

.PHONY: all lint test elab mutants coverage coverage-run coverage-report FORCE lint-format format clean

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

# Planted faults: each row of dv/mutants/mutants.tsv is applied to its own copy and run
# against its test, and every fault must be killed, proved equivalent or waived with a reason.
# Each row is a job of its own (mutant-<id>), and make mutant-<id> runs one row alone.
ifndef MUTANT_IDS
MUTANT_IDS := $(shell $(PYTHON) scripts/mutants.py ids)
endif
MUTANT_JOBS := $(addprefix mutant-,$(MUTANT_IDS))
MUTANT_REPORT = $(PYTHON) scripts/mutants.py report --build $(abspath $(BUILD)) $(MUTANT_IDS)

# Tests, in parallel; a listed known failure does not fail the run. Every model is built
# first. The jobs then start from the longest down, by the processor seconds kept in
# dv/bin/durations.txt (copy it from $(BUILD)/results/durations.txt after a whole run; see
# dv/bin/schedule for jobs not listed there), and the joined tests come last, after their
# jobs. WITH_MUTANTS=1 runs the planted faults in the same job slots and reports them after
# the tests, so neither waits for the other.
#
# The models get a make of their own because make defers a target whose prerequisite is
# still building when it first reaches it until every later target has started. The
# longest tests wait on the top-level models, so in one make they would start last.
WITH_MUTANTS ?= 0
MUTANT_SECONDS := 150
RUN_JOBS = $(filter-out $(JOINED_TESTS),$(TESTS)) $(TEST_PARTS) \
  $(if $(filter 1,$(WITH_MUTANTS)),$(MUTANT_JOBS))
TEST_ORDER = $(shell dv/bin/schedule dv/bin/durations.txt $(MUTANT_SECONDS) $(RUN_JOBS)) \
  $(JOINED_TESTS)

test:
	@rm -rf $(BUILD)/results
	@$(MAKE) --no-print-directory -k -j$(NPROC) models || true
	@$(MAKE) --no-print-directory -k -j$(NPROC) HFS_MODELS_READY=1 \
	  $(addprefix $(BUILD)/results/,$(TEST_ORDER:=.res)) || true
	@status=0; \
	  dv/bin/summarize $(BUILD)/results dv/known_failures.txt $(TESTS) || status=1; \
	  $(if $(filter 1,$(WITH_MUTANTS)),$(MUTANT_REPORT) || status=1;) \
	  exit $$status

$(BUILD)/results/mutant-%.res: FORCE | $(MODEL_TOOLS)
	@$(PYTHON) scripts/mutants.py one --build $(abspath $(BUILD)) $*

mutants:
	@rm -f $(BUILD)/results/mutant-*
	@$(MAKE) --no-print-directory -k -j$(NPROC) \
	  $(addprefix $(BUILD)/results/,$(MUTANT_JOBS:=.res)) || true
	@$(MUTANT_REPORT)

mutant-%: FORCE
	@rm -f $(BUILD)/results/mutant-$*.res
	@$(MAKE) --no-print-directory $(BUILD)/results/mutant-$*.res
	@$(PYTHON) scripts/mutants.py report --build $(abspath $(BUILD)) $*

# Coverage: every test on coverage models in $(BUILD)/coverage, then the merged table per
# unit. Old runs are removed first, so a test that no longer runs leaves nothing behind.
# coverage-run runs only the tests that COVER_TESTS names (% patterns allowed) into the same
# folder and keeps the runs of the others, so that the long top-level runs can be spread out.
# As in make test, the models of those tests are built first and the jobs of a joined test are
# scheduled by their own lengths. HFS_MODELS_READY=1 keeps the coverage models of an earlier run.
# coverage-report merges what is there, and fails while any test lacks a run on the current
# sources.
COVERAGE_BUILD = $(BUILD)/coverage
COVER_TESTS ?=
COVER_RUN = $(filter $(COVER_TESTS),$(TESTS))
COVER_JOINED = $(filter $(JOINED_TESTS),$(COVER_RUN))
COVER_JOBS = $(filter-out $(JOINED_TESTS),$(COVER_RUN)) \
  $(foreach test,$(COVER_JOINED),$(TEST_PARTS_$(test)))
COVER_ORDER = $(shell dv/bin/schedule dv/bin/durations.txt $(MUTANT_SECONDS) $(COVER_JOBS)) \
  $(COVER_JOINED)
COVER_SCRIPT = $(PYTHON) scripts/coverage.py

coverage:
	@if [ -d $(COVERAGE_BUILD) ]; then find $(COVERAGE_BUILD) -name coverage.dat -delete; fi
	@rm -rf $(COVERAGE_BUILD)/stamps
	@$(COVER_SCRIPT) stamp $(COVERAGE_BUILD) $(TESTS)
	@$(MAKE) --no-print-directory test COVERAGE=1 BUILD=$(COVERAGE_BUILD); status=$$?; \
	  $(COVER_SCRIPT) report $(COVERAGE_BUILD) $(TESTS) || status=1; exit $$status

coverage-run:
	@if [ -z "$(COVER_RUN)" ]; then echo "COVER_TESTS names no test"; exit 1; fi
	@for test in $(COVER_RUN); do \
	  if [ -d $(COVERAGE_BUILD)/$$test ]; then find $(COVERAGE_BUILD)/$$test -name coverage.dat -delete; fi; \
	  rm -f $(COVERAGE_BUILD)/results/$$test.res; \
	done
	@$(COVER_SCRIPT) stamp $(COVERAGE_BUILD) $(COVER_RUN)
	@$(MAKE) --no-print-directory -k -j$(NPROC) COVERAGE=1 BUILD=$(COVERAGE_BUILD) cover-models || true
	@$(MAKE) --no-print-directory -k -j$(NPROC) COVERAGE=1 BUILD=$(COVERAGE_BUILD) \
	  HFS_MODELS_READY=1 $(addprefix $(COVERAGE_BUILD)/results/,$(COVER_ORDER:=.res)) || true
	@dv/bin/summarize $(COVERAGE_BUILD)/results dv/known_failures.txt $(COVER_RUN)

# Models of the tests that COVER_TESTS names, for the coverage-run above
.PHONY: cover-models
cover-models: $(MODEL_TOOLS) $(sort $(foreach test,$(COVER_RUN),\
  $(if $(SIM_MODEL_$(test)),$(BUILD)/sim/$(SIM_MODEL_$(test))/status) $(call top_models_of,$(test))))

coverage-report:
	@$(COVER_SCRIPT) report $(COVERAGE_BUILD) $(TESTS)

clean:
	rm -rf $(BUILD)
