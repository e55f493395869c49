# LEVEL-1 PIPELINE UNIT TEST AND PROOF
# Only variables of this fragment are used, so make -f mk/l1.mk works too.
BUILD ?= build
L1_BUILD := $(BUILD)/l1
L1_VERILATOR ?= $(or $(VERILATOR),bash scripts/vlt.sh)
L1_SBY ?= sby
L1_SEED ?= 1
L1_BUILDS := small large
L1_PARAMS_large := -GNUM_BARREL=32 -GNUM_ENDCAP=72
L1_PARAMS_small := -GNUM_BARREL=8 -GNUM_ENDCAP=16
L1_RTL := rtl/smp_l1.v rtl/smp_l1_copy.v rtl/smp_l1_rec.v rtl/smp_l1_ro.v rtl/smp_ram_sp.v \
          rtl/smp_secded_enc.v rtl/smp_secded_dec.v
L1_MODELS := dv/models/fakeram7_256x256.v dv/models/fakeram7_64x256.v dv/models/fakeram_256x64.v \
             dv/models/fakeram7_64x28.v
L1_SOURCES := dv/unit/l1/tb_smp_l1.sv dv/checkers/smp_l1_chk.sv \
              $(L1_RTL) $(L1_MODELS)
L1_DEPS := $(L1_SOURCES) dv/checkers/smp_l1_bound.svh $(wildcard rtl/include/*.vh) rtl/lint/verilator.vlt
L1_VLT_FLAGS := $(VLT_MUTANT_FLAGS) $(VLT_COVER_FLAGS) --binary --timing -Wall --assert -j $(or $(VLT_JOBS),0) $(VLT_OPT_FLAGS) \
                --x-assign unique --x-initial unique -Wno-UNUSEDPARAM \
                +incdir+rtl/include rtl/lint/verilator.vlt
L1_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(L1_SEED)

.PHONY: test-l1 test-l1-build formal-l1

test-l1-build: $(foreach b,$(L1_BUILDS),$(L1_BUILD)/$(b)/Vtb_smp_l1)

$(foreach b,$(L1_BUILDS),$(L1_BUILD)/$(b)/Vtb_smp_l1): $(L1_BUILD)/%/Vtb_smp_l1: $(L1_DEPS) $(VLT_FLAGS_FILE)
	@mkdir -p $(@D)
	$(L1_VERILATOR) $(L1_VLT_FLAGS) $(L1_PARAMS_$*) -GSEED=$(L1_SEED) --top-module tb_smp_l1 \
	  -Mdir $(@D) -o Vtb_smp_l1 $(L1_SOURCES) > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

test-l1: test-l1-build
	@status=0; \
	for b in $(L1_BUILDS); do \
	  ./$(L1_BUILD)/$$b/Vtb_smp_l1 $(L1_RUN_FLAGS) $(call COVER_FILE,test-l1.$$b) || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS: test-l1"; \
	else echo "FAIL: test-l1 a testbench run failed, see above"; exit 1; fi

TEST_TARGETS += test-l1

# Proof of event order, no loss or duplication, busy before a refusal and
# progress within the bound by k-induction, and the covers that show the
# events it speaks of do happen. The tasks of the two builds run side by side.
L1_FORMAL_SMALL := prove track progress stream full
L1_FORMAL_LARGE := large track_large progress_large

formal-l1:
	@rm -rf $(BUILD)/formal-l1
	@mkdir -p $(BUILD)/formal-l1
	@run() { for t in "$$@"; do \
	    $(L1_SBY) -f -d $(BUILD)/formal-l1/$$t formal/l1/smp_l1.sby $$t > $(BUILD)/formal-l1/$$t.log 2>&1; \
	  done; }; \
	run $(L1_FORMAL_SMALL) & run $(L1_FORMAL_LARGE) & wait
	@status=0; \
	for t in $(L1_FORMAL_SMALL) $(L1_FORMAL_LARGE); do \
	  log=$(BUILD)/formal-l1/$$t.log; \
	  secs=$$(sed -n 's/.*summary: Elapsed clock time.*(\([0-9]*\)).*/\1/p' $$log 2>/dev/null); \
	  if grep -q "DONE (PASS" $$log 2>/dev/null; then \
	    case $$t in \
	      stream|full) echo "formal-l1 $$t: every cover reached ($$secs s)";; \
	      progress*) echo "formal-l1 $$t: proven by k-induction at depth 2 ($$secs s)";; \
	      *) echo "formal-l1 $$t: proven by k-induction at depth 4 ($$secs s)";; \
	    esac; \
	  else \
	    tail -n 20 $$log 2>/dev/null; \
	    echo "formal-l1 $$t: not proven, see $$log"; \
	    status=1; \
	  fi; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS: formal-l1"; \
	else echo "FAIL: formal-l1 a task did not pass"; exit 1; fi

FORMAL_TARGETS += formal-l1
