# CALIBRATION ENGINE TEST AND PROOF
# The testbench drives smp_calib with behavioural link models at the small
# build size, with the checker bound. Usable alone with make -f mk/calib.mk.
BUILD ?= build
CALIB_OUT := $(BUILD)/calib
CALIB_VERILATOR ?= $(or $(VERILATOR),bash scripts/vlt.sh)
CALIB_SBY ?= sby
CALIB_SEED ?= 1
CALIB_VLT_FLAGS := $(VLT_MUTANT_FLAGS) $(VLT_COVER_FLAGS) --binary --timing -Wall --assert -j $(or $(VLT_JOBS),0) $(VLT_OPT_FLAGS) --x-assign unique \
                   --x-initial unique +incdir+rtl/include -Wno-UNUSEDPARAM --timescale 1ns/1ps
CALIB_SOURCES := dv/unit/calib/tb_smp_calib.vlt rtl/smp_calib.v dv/checkers/smp_calib_chk.sv dv/unit/calib/tb_smp_calib.sv
CALIB_DEPS := $(CALIB_SOURCES) dv/checkers/smp_calib_bound.svh $(wildcard rtl/include/*.vh)

.PHONY: test-calib test-calib-build formal-calib

$(CALIB_OUT)/test-calib/Vtb_smp_calib: $(CALIB_DEPS) $(VLT_FLAGS_FILE)
	@mkdir -p $(@D)
	$(CALIB_VERILATOR) $(CALIB_VLT_FLAGS) --top-module tb_smp_calib -Mdir $(@D) -o Vtb_smp_calib \
	  $(CALIB_SOURCES)

test-calib-build: $(CALIB_OUT)/test-calib/Vtb_smp_calib

test-calib: test-calib-build
	cd $(CALIB_OUT)/test-calib && ./Vtb_smp_calib +verilator+rand+reset+2 +verilator+seed+$(CALIB_SEED) $(call COVER_FILE,test-calib)

# Time bound by k-induction at two links and an orbit of 16 crossings, one
# task per run configuration.
CALIB_FV_TASKS := 3

formal-calib:
	@rm -rf $(CALIB_OUT)/formal-calib
	@mkdir -p $(CALIB_OUT)/formal-calib
	@cd formal/calib && $(CALIB_SBY) -f --prefix ../../$(CALIB_OUT)/formal-calib/calib \
	  calib.sby > ../../$(CALIB_OUT)/formal-calib/sby.log 2>&1; \
	grep -E "DONE|ERROR" ../../$(CALIB_OUT)/formal-calib/sby.log
	@tasks=$$(grep -c "DONE (PASS" $(CALIB_OUT)/formal-calib/sby.log); \
	if [ "$$tasks" -eq $(CALIB_FV_TASKS) ] && ! grep -qE "DONE \((FAIL|UNKNOWN|ERROR|TIMEOUT)" $(CALIB_OUT)/formal-calib/sby.log; then \
	  echo "PASS: formal-calib"; \
	else \
	  echo "FAIL: formal-calib $$tasks of $(CALIB_FV_TASKS) tasks passed"; exit 1; \
	fi

TEST_TARGETS += test-calib
FORMAL_TARGETS += formal-calib

# Equivalence of surviving mutant M038 with the design, two links from reset,
# by k-induction on a miter of both copies with the invariant that relates
# their registers (formal/calib_m038).
CALIB_M038_OUT := $(CALIB_OUT)/formal-calib-m038

.PHONY: formal-calib-m038

formal-calib-m038:
	@rm -rf $(CALIB_M038_OUT)
	@mkdir -p $(CALIB_M038_OUT)
	@ln -s $(CURDIR)/rtl $(CALIB_M038_OUT)/rtl
	@cp formal/calib_m038/m038.sby formal/calib_m038/smp_calib_m038_fv.sv $(CALIB_M038_OUT)/
	@python3 scripts/mutants.py apply --id M038 --out $(CALIB_M038_OUT)/smp_calib_m038.v
	@sed -i 's/^module smp_calib #/module smp_calib_m038 #/' $(CALIB_M038_OUT)/smp_calib_m038.v
	@grep -q '^module smp_calib_m038 #' $(CALIB_M038_OUT)/smp_calib_m038.v || \
	  { echo "FAIL: formal-calib-m038 module of the mutant copy not renamed"; exit 1; }
	@cd $(CALIB_M038_OUT) && $(CALIB_SBY) -f m038.sby > sby.log 2>&1; \
	if grep -q "DONE (PASS, rc=0)" sby.log; then \
	  echo "PASS: formal-calib-m038"; \
	else \
	  tail -n 5 sby.log; echo "FAIL: formal-calib-m038"; exit 1; \
	fi

FORMAL_TARGETS += formal-calib-m038

# The same equivalence by eqy, from the ports alone. Not in make formal:
# abc pdr took from 224 s to more than 28 minutes on this miter in repeated
# runs, because its schedule depends on elapsed time.
CALIB_EQY ?= eqy
CALIB_EQV_OUT := $(CALIB_OUT)/formal-calib-eqv

.PHONY: formal-calib-eqv

formal-calib-eqv:
	@rm -rf $(CALIB_EQV_OUT)
	@mkdir -p $(CALIB_EQV_OUT)/mutant
	@ln -s $(CURDIR)/rtl $(CALIB_EQV_OUT)/rtl
	@ln -s $(CURDIR)/formal/calib_eqv $(CALIB_EQV_OUT)/eqv
	@python3 scripts/mutants.py apply --id M038 --out $(CALIB_EQV_OUT)/mutant/smp_calib.v
	@cd $(CALIB_EQV_OUT) && $(CALIB_EQY) -f eqv/calib.eqy > eqy.log 2>&1; \
	if grep -q "DONE (PASS, rc=0)" eqy.log; then \
	  echo "PASS: formal-calib-eqv"; \
	else \
	  tail -n 5 eqy.log; echo "FAIL: formal-calib-eqv"; exit 1; \
	fi

