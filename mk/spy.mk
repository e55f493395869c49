# SNAPSHOT AND PLAYBACK UNIT TEST
# The testbench runs at both build sizes. Usable alone with make -f mk/spy.mk.
BUILD ?= build
SPY_OUT := $(BUILD)/spy
SPY_VERILATOR ?= $(or $(VERILATOR),bash scripts/vlt.sh)
SPY_SEED ?= 1
SPY_VLT_FLAGS := $(VLT_MUTANT_FLAGS) $(VLT_COVER_FLAGS) --binary --timing -Wall --assert -j $(or $(VLT_JOBS),0) $(VLT_OPT_FLAGS) \
                 --x-assign unique --x-initial unique +incdir+rtl/include rtl/lint/verilator.vlt
SPY_SOURCES := dv/unit/spy/tb_smp_spy.sv dv/checkers/smp_spy_chk.sv rtl/smp_spy.v rtl/smp_ram_sp.v \
               dv/models/fakeram_256x64.v dv/models/fakeram7_64x28.v dv/models/fakeram7_256x256.v \
               dv/models/fakeram7_64x256.v
SPY_DEPS := $(SPY_SOURCES) $(wildcard rtl/include/*.vh) rtl/lint/verilator.vlt
SPY_PARAMS_small := -GNUM_BARREL=8 -GNUM_ENDCAP=16
SPY_PARAMS_large := -GNUM_BARREL=32 -GNUM_ENDCAP=72
SPY_BINS := $(SPY_OUT)/small/Vtb_smp_spy $(SPY_OUT)/large/Vtb_smp_spy

.PHONY: test-spy test-spy-build

$(SPY_OUT)/%/Vtb_smp_spy: $(SPY_DEPS) $(VLT_FLAGS_FILE)
	@mkdir -p $(@D)
	$(SPY_VERILATOR) $(SPY_VLT_FLAGS) $(SPY_PARAMS_$*) --top-module tb_smp_spy \
	  -Mdir $(@D) -o Vtb_smp_spy $(SPY_SOURCES) > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

test-spy-build: $(SPY_BINS)

test-spy: test-spy-build
	@status=0; \
	for b in small large; do \
	  ./$(SPY_OUT)/$$b/Vtb_smp_spy +verilator+rand+reset+2 +verilator+seed+$(SPY_SEED) \
	    $(call COVER_FILE,test-spy.$$b) || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS: test-spy"; \
	else echo "FAIL: test-spy a testbench run failed, see above"; exit 1; fi

TEST_TARGETS += test-spy
