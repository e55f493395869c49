# REGISTER FILE TESTS
# The testbench runs at both build sizes, and the C header is checked against
# the register map. Usable alone with make -f mk/regs.mk.
BUILD ?= build
REGS_OUT := $(BUILD)/timregs
REGS_VERILATOR ?= $(or $(VERILATOR),bash scripts/vlt.sh)
REGS_PYTHON ?= python3
REGS_SEED ?= 1
REGS_VLT_FLAGS := $(VLT_MUTANT_FLAGS) $(VLT_COVER_FLAGS) --binary --timing -Wall --assert -j $(or $(VLT_JOBS),0) $(VLT_OPT_FLAGS) --x-assign unique --x-initial unique \
                  +incdir+rtl/include rtl/lint/verilator.vlt
REGS_SOURCES := dv/unit/regs/tb_smp_regs.vlt dv/unit/regs/tb_smp_regs.sv \
                dv/checkers/smp_apb_chk.sv rtl/smp_regs.v
REGS_DEPS := $(REGS_SOURCES) $(wildcard rtl/include/*.vh)
REGS_PARAMS_small := -GNUM_BARREL=8 -GNUM_ENDCAP=16
REGS_PARAMS_large := -GNUM_BARREL=32 -GNUM_ENDCAP=72
REGS_BINS := $(REGS_OUT)/regs-small/Vtb_smp_regs $(REGS_OUT)/regs-large/Vtb_smp_regs

.PHONY: test-regs test-regs-build test-regs-header test-regs-header-build

$(REGS_OUT)/regs-%/Vtb_smp_regs: $(REGS_DEPS) $(VLT_FLAGS_FILE)
	@mkdir -p $(@D)
	$(REGS_VERILATOR) $(REGS_VLT_FLAGS) $(REGS_PARAMS_$*) --top-module tb_smp_regs \
	  -Mdir $(@D) -o Vtb_smp_regs $(REGS_SOURCES)

test-regs-build: $(REGS_BINS)

test-regs: test-regs-build
	@set -e; for bin in $(REGS_BINS); do \
	  echo "run $$bin"; \
	  (cd $$(dirname $$bin) && ./Vtb_smp_regs +verilator+rand+reset+2 +verilator+seed+$(REGS_SEED) \
	    $(call COVER_FILE,test-regs.$$(basename $$(dirname $$bin)))); \
	done
	@echo "PASS: test-regs"

test-regs-header-build:

test-regs-header:
	@$(REGS_PYTHON) scripts/check_regs_header.py rtl/include/smp_regmap.vh sw/smp_regs.h \
	  $(REGS_OUT)/header

TEST_TARGETS += test-regs test-regs-header
