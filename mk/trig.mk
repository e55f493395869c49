# TOOLS AND FLAGS
# Only variables of this fragment are used, so make -f mk/trig.mk works too.
BUILD ?= build
TRIG_BUILD := $(BUILD)/trig
TRIG_VERILATOR ?= $(or $(VERILATOR),bash scripts/vlt.sh)
TRIG_SBY ?= sby
TRIG_PYTHON ?= python3
TRIG_SEED ?= 1
TRIG_BUILDS := large small
TRIG_PARAMS_large := -GNUM_BARREL=32 -GNUM_ENDCAP=72
TRIG_PARAMS_small := -GNUM_BARREL=8 -GNUM_ENDCAP=16
TRIG_INCLUDES := $(wildcard rtl/include/*.vh) rtl/smp_ovl_bounds.vh rtl/lint/verilator.vlt
TRIG_VLT_FLAGS := $(VLT_MUTANT_FLAGS) $(VLT_COVER_FLAGS) --binary --timing -Wall --assert -j $(or $(VLT_JOBS),0) $(VLT_OPT_FLAGS) --x-assign unique --x-initial unique \
                  --output-split 4000 +incdir+rtl/include +incdir+rtl rtl/lint/verilator.vlt
TRIG_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(TRIG_SEED) +verilator+quiet

# UNIT TESTS
# Every testbench is built and run for both builds. $(1) test name,
# $(2) testbench module, $(3) sources.
define TRIG_TEST
.PHONY: test-$(1) test-$(1)-build

test-$(1)-build: $(foreach b,$(TRIG_BUILDS),$(TRIG_BUILD)/test-$(1)/$(b)/V$(2))

$(foreach b,$(TRIG_BUILDS),$(TRIG_BUILD)/test-$(1)/$(b)/V$(2)): $(TRIG_BUILD)/test-$(1)/%/V$(2): $(3) $(TRIG_INCLUDES) $(VLT_FLAGS_FILE)
	@mkdir -p $$(@D)
	$(TRIG_VERILATOR) $(TRIG_VLT_FLAGS) $$(TRIG_PARAMS_$$*) -GSEED=$(TRIG_SEED) --top-module $(2) \
	  -Mdir $$(@D) -o V$(2) $(3) > $$(@D)/build.log 2>&1 || { cat $$(@D)/build.log; exit 1; }

test-$(1): test-$(1)-build
	@status=0; \
	for b in $(TRIG_BUILDS); do \
	  ./$(TRIG_BUILD)/test-$(1)/$$$$b/V$(2) $(TRIG_RUN_FLAGS) $(call COVER_FILE,test-$(1).$$$$b) || status=1; \
	done; \
	if [ $$$$status -eq 0 ]; then echo "PASS: test-$(1)"; \
	else echo "FAIL: test-$(1) a testbench run failed, see above"; exit 1; fi

TEST_TARGETS += test-$(1)
endef

$(eval $(call TRIG_TEST,overlap,tb_smp_overlap,dv/unit/overlap/tb_smp_overlap.sv rtl/smp_overlap.v))
$(eval $(call TRIG_TEST,cand-dec,tb_smp_cand_dec,dv/unit/cand_dec/tb_smp_cand_dec.sv rtl/smp_cand_dec.v))
$(eval $(call TRIG_TEST,mult,tb_smp_mult,dv/unit/mult/tb_smp_mult.sv rtl/smp_mult.v))
$(eval $(call TRIG_TEST,out-fmt,tb_smp_out_fmt,dv/unit/out_fmt/tb_smp_out_fmt.sv dv/checkers/smp_out_fmt_chk.sv rtl/smp_out_fmt.v))

# OVERLAP BOUNDARY TABLE
# The committed table must be exactly what its generator writes.
.PHONY: test-ovl-table test-ovl-table-build

test-ovl-table-build:
	@mkdir -p $(TRIG_BUILD)/test-ovl-table

test-ovl-table: test-ovl-table-build
	@$(TRIG_PYTHON) scripts/gen_ovl_bounds.py $(TRIG_BUILD)/test-ovl-table/smp_ovl_bounds.vh || \
	  { echo "FAIL: test-ovl-table generator did not run"; exit 1; }
	@if cmp -s $(TRIG_BUILD)/test-ovl-table/smp_ovl_bounds.vh rtl/smp_ovl_bounds.vh; then \
	  echo "PASS: test-ovl-table"; \
	else \
	  diff $(TRIG_BUILD)/test-ovl-table/smp_ovl_bounds.vh rtl/smp_ovl_bounds.vh | head -20; \
	  echo "FAIL: test-ovl-table rtl/smp_ovl_bounds.vh differs from scripts/gen_ovl_bounds.py"; \
	  exit 1; \
	fi

TEST_TARGETS += test-ovl-table

# OUTPUT TIMING PROOF
# Unbounded proofs (abc pdr) of both builds, and covers that show the
# second frame is reachable under the timing-unit assumptions.
.PHONY: formal-out-timing

formal-out-timing:
	@rm -rf $(TRIG_BUILD)/formal-out-timing
	@mkdir -p $(TRIG_BUILD)/formal-out-timing
	@cd formal/out_timing && $(TRIG_SBY) -f --prefix ../../$(TRIG_BUILD)/formal-out-timing/out_timing \
	  out_timing.sby > ../../$(TRIG_BUILD)/formal-out-timing/sby.log 2>&1; \
	grep -E "DONE|ERROR" ../../$(TRIG_BUILD)/formal-out-timing/sby.log
	@tasks=$$(grep -c "DONE (PASS" $(TRIG_BUILD)/formal-out-timing/sby.log); \
	if [ "$$tasks" -eq 6 ] && ! grep -qE "DONE \((FAIL|UNKNOWN|ERROR|TIMEOUT)" $(TRIG_BUILD)/formal-out-timing/sby.log; then \
	  echo "PASS: formal-out-timing"; \
	else \
	  echo "FAIL: formal-out-timing $$tasks of 6 tasks passed, see $(TRIG_BUILD)/formal-out-timing/sby.log"; \
	  exit 1; \
	fi

FORMAL_TARGETS += formal-out-timing
