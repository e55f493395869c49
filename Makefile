# Every mk/*.mk fragment is included below. A fragment defines its own targets
# and registers them in these lists:
#
#   TEST_TARGETS   += test-<name>    run by make test, in parallel
#   FORMAL_TARGETS += formal-<name>  run by make formal, in parallel
#
# A registered target runs from the repository root, writes its output under
# build/<target>/, prints a final PASS: or FAIL: line and exits non-zero on
# failure. make test keeps its log in build/logs/<target>.log. Each test target
# also has a compile-only companion <target>-build, so that a mutant run can
# tell a build error from a kill. VLT_TEST defines both for a Verilator testbench:
#
#   $(eval $(call VLT_TEST,test-<name>,<top module>,<sources>,<extra flags>,<run args>))
#
# <sources> may name the build file lists (-f rtl/smp_small.f). A fragment may
# set <target>_TIMEOUT in seconds (default TEST_TIMEOUT) and must not edit the
# lists or targets of another fragment. A fragment with its own Verilator rule
# should use $(VLT_FLAGS), or at least $(VLT_MUTANT_FLAGS). A target listed in
# dv/known_issues.txt (one "<target> <reason>" per line) still runs, but its
# failure does not fail make test.

SHELL := bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := help
MAKEFLAGS += --no-print-directory

NPROC := $(shell nproc 2>/dev/null || echo 2)
BUILD := build
LOGS := $(BUILD)/logs
PYTHON ?= python3

# TOOLS
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
SBY ?= sby
VERIBLE_FORMAT ?= verible-verilog-format

# BUILDS
BUILDS := large small
TOP := smp_top
PARAMS_large := NUM_BARREL=32 NUM_ENDCAP=72
PARAMS_small := NUM_BARREL=8 NUM_ENDCAP=16
SIM_MODELS := dv/models/fakeram7_256x256.v
RTL_SOURCES := $(wildcard rtl/*.v rtl/include/*.vh rtl/*.f)

# SIMULATION
# Random initial state everywhere, on a fixed seed that a test may override.
SEED ?= 1
VLT_JOBS ?= 0
VLT_MUTANT_FLAGS ?=
VLT_FLAGS = --binary --timing -Wall --assert -j $(VLT_JOBS) $(VLT_MUTANT_FLAGS) \
            --x-assign unique --x-initial unique +incdir+rtl/include rtl/lint/verilator.vlt
VLT_RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+$(SEED)
TEST_TIMEOUT ?= 900
FORMAL_TIMEOUT ?= 1800
MUTANT_TIMEOUT ?= 900

TEST_TARGETS :=
FORMAL_TARGETS :=

# $(1) target, $(2) top module, $(3) sources, $(4) extra Verilator flags,
# $(5) run arguments
define VLT_TEST
.PHONY: $(1) $(1)-build
$(1)-build: $(BUILD)/$(1)/V$(2)

$(BUILD)/$(1)/V$(2): $(filter-out -f -v,$(3)) $(RTL_SOURCES) $(SIM_MODELS)
	@mkdir -p $(BUILD)/$(1)
	$(VERILATOR) $(VLT_FLAGS) $(4) --top-module $(2) -Mdir $(BUILD)/$(1) -o V$(2) $(3)

$(1): $(1)-build
	$(BUILD)/$(1)/V$(2) $(VLT_RUN_FLAGS) $(5)
endef

include $(sort $(wildcard mk/*.mk))

.PHONY: help lint test elab formal mutants coverage synth synth-flops synth-timing \
        pnr ci format clean FORCE

help:
	@echo "targets: lint test elab formal mutants coverage synth pnr ci format clean"

# LINT
lint:
	@bash scripts/lint.sh $(foreach b,$(BUILDS),$(b):"$(PARAMS_$(b))")

# TESTS
# Every registered target runs in its own make, under a wall-clock limit. The
# summary decides the result from the exit code and the PASS: and FAIL: lines.
test:
	@mkdir -p $(LOGS)
	@rm -f $(addprefix $(LOGS)/,$(addsuffix .rc,$(TEST_TARGETS)))
	@$(if $(TEST_TARGETS),$(MAKE) -k -j$(NPROC) $(addprefix $(LOGS)/,$(addsuffix .rc,$(TEST_TARGETS))) || true)
	@$(PYTHON) scripts/summary.py test $(TEST_TARGETS)

formal:
	@mkdir -p $(LOGS)
	@rm -f $(addprefix $(LOGS)/,$(addsuffix .rc,$(FORMAL_TARGETS)))
	@$(if $(FORMAL_TARGETS),$(MAKE) -k -j$(NPROC) $(addprefix $(LOGS)/,$(addsuffix .rc,$(FORMAL_TARGETS))) || true)
	@$(PYTHON) scripts/summary.py formal $(FORMAL_TARGETS)

$(LOGS)/%.rc: FORCE
	@mkdir -p $(LOGS)
	@echo "run $*"
	@status=0; timeout -k 10 $(or $($*_TIMEOUT),$(if $(filter $*,$(FORMAL_TARGETS)),$(FORMAL_TIMEOUT),$(TEST_TIMEOUT))) \
	  $(MAKE) $* > $(LOGS)/$*.log 2>&1 < /dev/null || status=$$?; echo $$status > $@

FORCE:

# ELABORATION
elab:
	@bash scripts/elab.sh $(foreach b,$(BUILDS),$(b):"$(PARAMS_$(b))")

# MUTANTS
mutants:
	@$(PYTHON) scripts/mutants.py run --timeout $(MUTANT_TIMEOUT)

# COVERAGE
coverage:
	@echo "coverage: FAIL not yet set up (line, branch and cover-point collection is not written)"
	@exit 1

# SYNTHESIS
# Flop count of the receivers, buffers and monitors, then ORFS synthesis and
# floorplan-level timing of the large build at both corners.
FLOP_LIMIT := 80000
FLOP_MODULES := smp_link_rx smp_sync_buf smp_frame_mon
ORFS_MAKE = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/$(1)/config.mk \
            WORK_HOME=$(CURDIR)/$(BUILD)/$(2) SMP_ROOT=$(CURDIR)

synth: synth-flops synth-timing

synth-flops:
	@$(PYTHON) scripts/flops.py --filelist rtl/smp_large.f $(addprefix --param ,$(PARAMS_large)) \
	  --limit $(FLOP_LIMIT) --out $(BUILD)/synth/flops.txt $(FLOP_MODULES)

synth-timing:
	@test -d "$(FLOW_HOME)" || { echo "synth: FAIL FLOW_HOME does not name an OpenROAD-flow-scripts flow directory"; exit 1; }
	$(call ORFS_MAKE,large,synth/orfs) floorplan
	@bash scripts/sta.sh large $(BUILD)/synth/orfs floorplan $(BUILD)/synth/timing.txt

# LAYOUT
# Stock ORFS flow on the small build, up to detailed routing.
pnr:
	@test -d "$(FLOW_HOME)" || { echo "pnr: FAIL FLOW_HOME does not name an OpenROAD-flow-scripts flow directory"; exit 1; }
	$(call ORFS_MAKE,small,pnr/orfs) route
	@bash scripts/sta.sh small $(BUILD)/pnr/orfs route $(BUILD)/pnr/timing.txt

# CI
# Each step must pass before the next one runs.
ci:
	$(MAKE) lint
	$(MAKE) test
	$(MAKE) elab
	$(MAKE) formal
	$(MAKE) mutants

format:
	$(VERIBLE_FORMAT) --inplace $(wildcard rtl/*.v)

clean:
	rm -rf $(BUILD)
