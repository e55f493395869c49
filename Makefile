# Every mk/*.mk fragment is included below. A fragment defines its own targets
# and registers them in these lists:
#
#   TEST_TARGETS   += test-<name>    run by make test, in parallel
#   FORMAL_TARGETS += formal-<name>  run by make formal, in parallel
#
# A registered target runs from the repository root, writes its output under
# build/<target>/, prints a final PASS: or FAIL: line and exits non-zero on
# failure. make test keeps its log and its exit status with the run time in
# seconds in $(BUILD)/logs/<target>.log and .rc. Each test target
# also has a compile-only companion <target>-build, so that a mutant run can
# tell a build error from a kill. VLT_TEST defines both for a Verilator testbench:
#
#   $(eval $(call VLT_TEST,test-<name>,<top module>,<sources>,<extra flags>,<run args>))
#
# <sources> may name the build file lists (-f rtl/smp_small.f). A fragment may
# set <target>_TIMEOUT in seconds (default TEST_TIMEOUT) and must not edit the
# lists or targets of another fragment. A fragment with its own Verilator rule
# should use $(VLT_FLAGS), or at least $(VLT_MUTANT_FLAGS), -j $(VLT_JOBS) and
# $(VLT_OPT_FLAGS). A target whose build or run is among the longest goes into
# TEST_FIRST as well, so that make test starts it first. A target listed in
# dv/known_issues.txt (one "<target> <reason>" per line) still runs, but its
# failure does not fail make test.

SHELL := bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := help
MAKEFLAGS += --no-print-directory

NPROC := $(shell nproc 2>/dev/null || echo 2)
BUILD ?= build
LOGS := $(BUILD)/logs
PYTHON ?= python3

# TOOLS
VERILATOR ?= bash scripts/vlt.sh
SLANG ?= slang
YOSYS ?= yosys
SBY ?= sby
VERIBLE_FORMAT ?= verible-verilog-format

# COMPILER CACHE
# Where ccache is installed, Verilator compiles its C++ through it, with the
# cache under $(BUILD) so that a clean build folder starts empty. Every
# testbench then takes the Verilator runtime from the cache, and a mutant copy
# whose test another row has built compiles only the files that its changed
# line reaches. The folder is exported as an absolute path, so the mutant
# copies share it.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
endif

# BUILDS
BUILDS := large small
TOP := smp_top
PARAMS_large := NUM_BARREL=32 NUM_ENDCAP=72
PARAMS_small := NUM_BARREL=8 NUM_ENDCAP=16
SIM_MODELS := dv/models/fakeram7_256x256.v dv/models/fakeram7_64x256.v dv/models/fakeram_256x64.v \
              dv/models/fakeram7_64x28.v
RTL_SOURCES := $(wildcard rtl/*.v rtl/include/*.vh rtl/*.f)

# SIMULATION
# Random initial state everywhere, on a fixed seed that a test may override.
SEED ?= 1
VLT_MUTANT_FLAGS ?=

# With COVER=1 every Verilator build also collects line and branch coverage of
# the RTL, and each run writes its data file as $(BUILD)/data/<run>.dat. A
# fragment adds $(VLT_COVER_FLAGS) to its build and $(call COVER_FILE,<run>)
# to each run. The run name is the target, or <target>.<suffix> for a target
# that runs several binaries. make test COVER=1 first deletes the data files
# of an earlier run, so that the folder holds those of this run alone.
COVER ?=
VLT_COVER_FLAGS = $(if $(filter 1,$(COVER)),--coverage-line dv/coverage/verilator.vlt)
COVER_FILE = $(if $(filter 1,$(COVER)),+verilator+coverage+file+$(abspath $(BUILD))/data/$(1).dat)
ifeq ($(COVER),1)
$(shell mkdir -p $(BUILD)/data)
endif

# Every Verilator binary depends on this file, which is rewritten only when
# the coverage or mutant flags change, so that switching COVER in one build
# folder rebuilds the binaries instead of running stale ones.
VLT_FLAGS_FILE := $(BUILD)/vlt-flags.txt
VLT_FLAGS_TEXT := $(VLT_COVER_FLAGS) $(VLT_MUTANT_FLAGS)
$(shell mkdir -p $(BUILD) && { echo '$(VLT_FLAGS_TEXT)' | cmp -s - $(VLT_FLAGS_FILE) || \
  echo '$(VLT_FLAGS_TEXT)' > $(VLT_FLAGS_FILE); })

# Verilator jobs of one testbench, for verilation and its C++ build. Alone a
# target takes the whole machine. make test runs NPROC targets at once, so it
# gives each TEST_VLT_JOBS to keep the machine from thrashing, and
# TEST_VLT_JOBS_LONG to a build that a fragment passes VLT_JOBS_LONG because
# the most runs wait for it: such a build may take every core that the runs
# and the other builds leave idle.
VLT_JOBS ?= 0
TEST_VLT_JOBS ?= 2
TEST_VLT_JOBS_LONG ?= $(NPROC)

# The generated C++ is compiled at -O1 and its start-up code at -O0. This
# takes about a third less compiler time than the default -Os, and no test
# runs long enough for the difference in speed to matter.
VLT_OPT_FLAGS ?= -MAKEFLAGS 'OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1'
VLT_FLAGS = --binary --timing -Wall --assert -j $(VLT_JOBS) $(VLT_OPT_FLAGS) $(VLT_MUTANT_FLAGS) $(VLT_COVER_FLAGS) \
            --x-assign unique --x-initial unique +incdir+rtl/include rtl/lint/verilator.vlt
VLT_RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+$(SEED)
TEST_TIMEOUT ?= 900
FORMAL_TIMEOUT ?= 1800
MUTANT_TIMEOUT ?= 900

TEST_TARGETS :=
FORMAL_TARGETS :=

# Targets with the longest build or run, started first by make test. A
# fragment may add its own. TEST_LONGEST orders the longest runs across the
# fragments, longest first, by the run seconds that the exit code files of
# the last make ci recorded, and make test starts them before the rest of
# TEST_FIRST.
TEST_FIRST :=
TEST_LONGEST := test-top-l1-ecc-inj-large test-top-meta-sweep test-top-recal-large test-top-prbs-large \
                test-top-meta-phyreset test-top-l1-large test-top-e2e-large test-top-meta-corner \
                test-top-meta-pulse-path test-top-cfg-meet-large test-top-l1-ecc-sat test-top-l1-ovf \
                test-top-cal-errors

# $(1) target, $(2) top module, $(3) sources, $(4) extra Verilator flags,
# $(5) run arguments
define VLT_TEST
.PHONY: $(1) $(1)-build
$(1)-build: $(BUILD)/$(1)/V$(2)

$(BUILD)/$(1)/V$(2): $(filter-out -f -v,$(3)) $(RTL_SOURCES) $(SIM_MODELS) $(VLT_FLAGS_FILE)
	@mkdir -p $(BUILD)/$(1)
	$(VERILATOR) $(VLT_FLAGS) $(4) --top-module $(2) -Mdir $(BUILD)/$(1) -o V$(2) $(3)

$(1): $(1)-build
	$(BUILD)/$(1)/V$(2) $(VLT_RUN_FLAGS) $(5) $(call COVER_FILE,$(1))
endef

# An eqy proof that a surviving mutant is equivalent to the design, run at
# NUM_CAND 2 and 4 on the script and wrapper of one folder under formal/. The
# mutant is applied to a copy from its row of the mutant table, and a row that
# no longer applies fails. $(1) target, $(2) mutant, $(3) folder under
# formal/, $(4) eqy script without .eqy, $(5) mutated file under rtl/
EQY ?= eqy
define EQY_MUTANT
.PHONY: $(1)
$(1):
	@rm -rf $(BUILD)/formal/$(1)
	@mkdir -p $(BUILD)/formal/$(1)/mutant
	@ln -s $(CURDIR)/rtl $(BUILD)/formal/$(1)/rtl
	@ln -s $(CURDIR)/formal/$(3) $(BUILD)/formal/$(1)/eqv
	@$(PYTHON) scripts/mutants.py apply --id $(2) --out $(BUILD)/formal/$(1)/mutant/$(5)
	@cd $(BUILD)/formal/$(1) && for cand in 2 4; do \
	  start=$$$$(date +%s); \
	  sed "s/@NUM_CAND@/$$$$cand/" eqv/$(4).eqy > $(4)_$$$$cand.eqy; \
	  $(EQY) -f $(4)_$$$$cand.eqy > eqy_$$$$cand.log 2>&1; \
	  if grep -q "DONE (PASS, rc=0)" eqy_$$$$cand.log; then \
	    echo "$(1): NUM_CAND $$$$cand equivalent ($$$$(( $$$$(date +%s) - start )) s)"; \
	  else \
	    tail -n 5 eqy_$$$$cand.log; echo "FAIL: $(1) (NUM_CAND $$$$cand)"; exit 1; \
	  fi; \
	done; echo "PASS: $(1)"

FORMAL_TARGETS += $(1)
endef

include $(sort $(wildcard mk/*.mk))

.PHONY: help lint test elab formal mutants coverage coverage-report synth synth-flops synth-timing synth-small \
        pnr ci format clean FORCE

help:
	@echo "targets: lint test elab coverage coverage-report formal mutants synth synth-small pnr gls sweep sweep-cal sweep-cal-large ci format clean"

# LINT
lint:
	@bash scripts/lint.sh $(foreach b,$(BUILDS),$(b):"$(PARAMS_$(b))")

# TESTS
# Every registered target runs in its own make, under a wall-clock limit. The
# summary decides the result from the exit code and the PASS: and FAIL: lines.
# make test is one make over the exit code files of all targets, and each of
# them depends on its compile-only companion, so a run starts as soon as its
# own testbench is built while the others are still building. A testbench
# that several targets share is built once, by this make, and no target holds
# a job slot while it waits for another to build it. The builds and the runs
# of this pass log to $(LOGS)/build.log. A target whose companion failed to
# build, or that this pass left without an exit code, runs once more without
# the prerequisite, so that it rebuilds and fails in its own log.
TEST_STARTS = $(foreach t,$(TEST_LONGEST),$(filter $(t),$(TEST_TARGETS))) \
              $(filter-out $(TEST_LONGEST),$(filter $(TEST_FIRST),$(TEST_TARGETS)))
TEST_ORDER = $(TEST_STARTS) $(filter-out $(TEST_STARTS),$(TEST_TARGETS))
TEST_STEP_TIMEOUT ?= 3600
TEST_RC_BUILD ?= %-build
TEST_RC_FILES = $(addprefix $(LOGS)/,$(addsuffix .rc,$(1)))
TEST_MAKE = $(MAKE) -k -j$(NPROC) VLT_JOBS=$(TEST_VLT_JOBS) VLT_JOBS_LONG=$(TEST_VLT_JOBS_LONG)

test:
	@mkdir -p $(LOGS)
	@rm -f $(call TEST_RC_FILES,$(TEST_TARGETS))
	@$(if $(filter 1,$(COVER)),rm -f $(BUILD)/data/*.dat,true)
	@echo "build and run $(words $(TEST_TARGETS)) test targets, log $(LOGS)/build.log"
	@start=$$(date +%s); \
	$(if $(TEST_TARGETS),timeout -k 10 $(TEST_STEP_TIMEOUT) $(TEST_MAKE) \
	  $(call TEST_RC_FILES,$(TEST_ORDER)) > $(LOGS)/build.log 2>&1 < /dev/null || true;) \
	echo "builds and runs took $$(( $$(date +%s) - start )) s"
	@missing=; for t in $(TEST_ORDER); do [ -s $(LOGS)/$$t.rc ] || missing="$$missing $$t"; done; \
	if [ -n "$$missing" ]; then \
	  echo "run again, each with its own build:$$missing"; \
	  $(TEST_MAKE) TEST_RC_BUILD= $$(for t in $$missing; do echo $(LOGS)/$$t.rc; done) || true; \
	fi
	@SMP_LOGS=$(LOGS) $(PYTHON) scripts/summary.py test $(TEST_TARGETS)

formal:
	@mkdir -p $(LOGS)
	@rm -f $(addprefix $(LOGS)/,$(addsuffix .rc,$(FORMAL_TARGETS)))
	@$(if $(FORMAL_TARGETS),$(MAKE) -k -j$(NPROC) $(addprefix $(LOGS)/,$(addsuffix .rc,$(FORMAL_TARGETS))) || true)
	@SMP_LOGS=$(LOGS) $(PYTHON) scripts/summary.py formal $(FORMAL_TARGETS)

# The run of one target. The time in the exit code file is that of the run
# alone, since a test target's build is its prerequisite.
define RUN_RC
@mkdir -p $(LOGS)
@echo "run $*"
@status=0; start=$$(date +%s); \
timeout -k 10 $(or $($*_TIMEOUT),$(if $(filter $*,$(FORMAL_TARGETS)),$(FORMAL_TIMEOUT),$(TEST_TIMEOUT))) \
  $(MAKE) $* > $(LOGS)/$*.log 2>&1 < /dev/null || status=$$?; \
echo "$$status $$(( $$(date +%s) - start ))" > $@
endef

$(call TEST_RC_FILES,$(TEST_TARGETS)): $(LOGS)/%.rc: $(TEST_RC_BUILD) FORCE
	$(RUN_RC)

$(LOGS)/%.rc: FORCE
	$(RUN_RC)

FORCE:

# ELABORATION
elab:
	@bash scripts/elab.sh $(foreach b,$(BUILDS),$(b):"$(PARAMS_$(b))")

# MUTANTS
# MUTANT_FORMAL_DONE names the exit code file of a make formal that runs
# beside this one, as in make ci.
MUTANT_FORMAL_DONE ?=

mutants:
	@$(PYTHON) scripts/mutants.py run --timeout $(MUTANT_TIMEOUT) --logs $(LOGS) \
	  $(if $(MUTANT_FORMAL_DONE),--formal-done $(MUTANT_FORMAL_DONE) --formal-timeout $(FORMAL_TIMEOUT))

# COVERAGE
# make test COVER=1 leaves one data file per run in $(BUILD)/data, and
# coverage-report reads them with the logs of the same run. The script merges
# the data files of the RTL, applies the listed exclusions, collects the cover
# points of the test plan from the logs and decides the result. make coverage
# does both in $(BUILD)/coverage, so that its binaries never replace those of
# a plain make test. make ci reports on the coverage build of its test step.
COVER_BUILD := $(BUILD)/coverage

coverage:
	@rm -rf $(COVER_BUILD)/data $(COVER_BUILD)/logs
	@mkdir -p $(COVER_BUILD)/data
	@start=$$(date +%s); \
	$(MAKE) BUILD=$(COVER_BUILD) COVER=1 test || true; \
	echo "coverage: tests took $$(( $$(date +%s) - start )) s"
	@$(MAKE) BUILD=$(COVER_BUILD) COVER=1 coverage-report

coverage-report:
	@$(PYTHON) scripts/coverage.py --build $(BUILD) --plan doc/verification.rst \
	  --exclusions dv/coverage/exclusions.txt $(addprefix --filelist ,$(foreach b,$(BUILDS),rtl/smp_$(b).f)) \
	  $(TEST_TARGETS)

# SYNTHESIS AND LAYOUT
# Targets synth, synth-small and pnr are defined in mk/pnr.mk.

# CI
# Lint and elab run beside the test step, which builds and runs with COVER=1,
# so the coverage step only reports on the data files and logs of that run.
# All three take COVER=1, because each make rewrites the flag file of the
# build folder that the test step's binaries depend on.
# The late steps start only when all three have passed: coverage, formal and
# mutants then run side by side. A survivor whose equivalence proof is a
# target of make formal waits for that target's exit code instead of running
# the proof again. Each step writes its own log, printed when its group has
# ended, and the run fails when any step fails or leaves no exit code.
CI_EARLY_STEPS := lint test elab
CI_LATE_STEPS := coverage formal mutants

# $(1) steps of one group. Prints each log with its exit code and the time
# from the group's start, and fails when any step failed or left no exit code.
define CI_REPORT
fail=0; \
for step in $(1); do \
  echo "make $$step"; \
  if [ -s $(BUILD)/ci/$$step.rc ]; then cat $(BUILD)/ci/$$step.log; read rc took < $(BUILD)/ci/$$step.rc; \
  else rc="none (not run)"; took=0; fi; \
  echo "ci: $$step ended $$took s after $(2) with exit code $$rc"; \
  [ "$$rc" = 0 ] || { echo "CI: FAIL $$step"; fail=1; }; \
done
endef

CI_STEP = ci_step() { \
  step=$$1; shift; status=0; \
  $(MAKE) "$$@" > $(BUILD)/ci/$$step.log 2>&1 < /dev/null || status=$$?; \
  echo "$$status $$(( $$(date +%s) - start ))" > $(BUILD)/ci/$$step.rc.tmp; \
  mv $(BUILD)/ci/$$step.rc.tmp $(BUILD)/ci/$$step.rc; return $$status; \
}

ci:
	@mkdir -p $(BUILD)/ci
	@rm -f $(BUILD)/ci/*.rc
	@date +%s > $(BUILD)/ci/start
	@start=$$(date +%s); $(CI_STEP); \
	ci_step lint lint COVER=1 & \
	ci_step test test COVER=1 & \
	ci_step elab elab COVER=1 & \
	wait; \
	$(call CI_REPORT,$(CI_EARLY_STEPS),the start); \
	echo "ci: lint, test and elab took $$(( $$(date +%s) - $$(cat $(BUILD)/ci/start) )) s"; \
	exit $$fail
	@rm -f $(addprefix $(LOGS)/,$(addsuffix .rc,$(FORMAL_TARGETS)))
	@start=$$(date +%s); $(CI_STEP); \
	ci_step coverage coverage-report COVER=1 & \
	ci_step formal formal & \
	ci_step mutants mutants MUTANT_FORMAL_DONE=$(BUILD)/ci/formal.rc & \
	wait; \
	$(call CI_REPORT,$(CI_LATE_STEPS),the early steps); \
	echo "ci: all steps took $$(( $$(date +%s) - $$(cat $(BUILD)/ci/start) )) s"; \
	exit $$fail

format:
	$(VERIBLE_FORMAT) --inplace $(wildcard rtl/*.v)

clean:
	rm -rf $(BUILD)
