# TIMING UNIT TESTS
# The testbench runs at both build sizes. Usable alone with make -f mk/timing.mk.
BUILD ?= build
TIMING_OUT := $(BUILD)/timregs
TIMING_VERILATOR ?= $(or $(VERILATOR),bash scripts/vlt.sh)
TIMING_SEED ?= 1
TIMING_VLT_FLAGS := $(VLT_MUTANT_FLAGS) $(VLT_COVER_FLAGS) --binary --timing -Wall --assert -j $(or $(VLT_JOBS),0) $(VLT_OPT_FLAGS) --x-assign unique --x-initial unique \
                    +incdir+rtl/include rtl/lint/verilator.vlt
TIMING_SOURCES := dv/unit/timing/tb_smp_timing.vlt dv/unit/timing/tb_smp_timing.sv \
                  dv/checkers/smp_timing_chk.sv rtl/smp_timing.v
TIMING_DEPS := $(TIMING_SOURCES) $(wildcard rtl/include/*.vh)
TIMING_PARAMS_small := -GNUM_BARREL=8 -GNUM_ENDCAP=16
TIMING_PARAMS_large := -GNUM_BARREL=32 -GNUM_ENDCAP=72
TIMING_BINS := $(TIMING_OUT)/timing-small/Vtb_smp_timing $(TIMING_OUT)/timing-large/Vtb_smp_timing

.PHONY: test-timing test-timing-build

$(TIMING_OUT)/timing-%/Vtb_smp_timing: $(TIMING_DEPS) $(VLT_FLAGS_FILE)
	@mkdir -p $(@D)
	$(TIMING_VERILATOR) $(TIMING_VLT_FLAGS) $(TIMING_PARAMS_$*) --top-module tb_smp_timing \
	  -Mdir $(@D) -o Vtb_smp_timing $(TIMING_SOURCES)

test-timing-build: $(TIMING_BINS)

test-timing: test-timing-build
	@set -e; for bin in $(TIMING_BINS); do \
	  echo "run $$bin"; \
	  (cd $$(dirname $$bin) && ./Vtb_smp_timing +verilator+rand+reset+2 +verilator+seed+$(TIMING_SEED) \
	    $(call COVER_FILE,test-timing.$$(basename $$(dirname $$bin)))); \
	done
	@echo "PASS: test-timing"

TEST_TARGETS += test-timing
