# RATE COUNTER UNIT TEST
# Only variables of this fragment are used, so make -f mk/rate.mk works too.
# Each build runs at the counter width of the block and at 10 bits, where
# counters saturate within an interval.
BUILD ?= build
RATE_BUILD := $(BUILD)/rate
RATE_VERILATOR ?= $(or $(VERILATOR),bash scripts/vlt.sh)
RATE_SEED ?= 1
RATE_WIDTHS := 32 10
RATE_PARAMS_large := -GNUM_BARREL=32 -GNUM_ENDCAP=72
RATE_PARAMS_small := -GNUM_BARREL=8 -GNUM_ENDCAP=16
RATE_RTL := rtl/smp_rate.v rtl/smp_rate_acc.v rtl/smp_ram_2p.v
RATE_MODELS := dv/models/fakeregfile_128x64.v dv/models/fakeregfile_64x64.v dv/models/fakeregfile_32x46.v
RATE_SOURCES := dv/unit/rate/tb_smp_rate.sv dv/checkers/smp_rate_chk.sv $(RATE_RTL) $(RATE_MODELS)
RATE_DEPS := $(RATE_SOURCES) dv/checkers/smp_rate_model.svh $(wildcard rtl/include/*.vh) rtl/lint/verilator.vlt
RATE_VLT_FLAGS := $(VLT_MUTANT_FLAGS) $(VLT_COVER_FLAGS) --binary --timing -Wall --assert -j $(or $(VLT_JOBS),0) \
                  $(VLT_OPT_FLAGS) --x-assign unique --x-initial unique -Wno-UNUSEDPARAM \
                  +incdir+rtl/include rtl/lint/verilator.vlt
RATE_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(RATE_SEED)

# $(1) build, $(2) counter width
define RATE_BIN
$(RATE_BUILD)/$(1)-$(2)/Vtb_smp_rate: $(RATE_DEPS) $(VLT_FLAGS_FILE)
	@mkdir -p $$(@D)
	$(RATE_VERILATOR) $(RATE_VLT_FLAGS) $(RATE_PARAMS_$(1)) -GCNT_W=$(2) -GSEED=$(RATE_SEED) \
	  --top-module tb_smp_rate -Mdir $$(@D) -o Vtb_smp_rate $(RATE_SOURCES) > $$(@D)/build.log 2>&1 || \
	  { tail -n 40 $$(@D)/build.log; exit 1; }
endef
$(foreach b,small large,$(foreach w,$(RATE_WIDTHS),$(eval $(call RATE_BIN,$(b),$(w)))))

# $(1) target, $(2) build
define RATE_TEST
.PHONY: $(1) $(1)-build
$(1)-build: $(foreach w,$(RATE_WIDTHS),$(RATE_BUILD)/$(2)-$(w)/Vtb_smp_rate)

$(1): $(1)-build
	@status=0; \
	for w in $(RATE_WIDTHS); do \
	  ./$(RATE_BUILD)/$(2)-$$$$w/Vtb_smp_rate $(RATE_RUN_FLAGS) $$(call COVER_FILE,$(1).$$$$w) || status=1; \
	done; \
	if [ $$$$status -eq 0 ]; then echo "PASS: $(1)"; \
	else echo "FAIL: $(1) a testbench run failed, see above"; exit 1; fi

TEST_TARGETS += $(1)
endef
$(eval $(call RATE_TEST,test-rate,small))
$(eval $(call RATE_TEST,test-rate-large,large))

# RATE COUNTER PROOF
# The unit at four barrel and four endcap links and 4-bit counters against a
# model of its intervals and one counter chosen in the first cycle
# (formal/rate). Bounded at 62 cycles from reset, which holds a start, a held
# boundary, an end, a skipped boundary in the next crossing, the publish and
# a read of the snapshot. The cover task reaches that read.
RATE_SBY ?= sby
RATE_FORMAL_OUT := $(BUILD)/formal-rate

.PHONY: formal-rate

formal-rate:
	@rm -rf $(RATE_FORMAL_OUT)
	@mkdir -p $(RATE_FORMAL_OUT)
	@$(RATE_SBY) -f --prefix $(RATE_FORMAL_OUT)/rate formal/rate/rate.sby > $(RATE_FORMAL_OUT)/sby.log 2>&1; \
	grep -E "DONE|ERROR|reached cover" $(RATE_FORMAL_OUT)/sby.log; \
	tasks=$$(grep -c "DONE (PASS" $(RATE_FORMAL_OUT)/sby.log); \
	if [ "$$tasks" -eq 2 ] && ! grep -qE "DONE \((FAIL|UNKNOWN|ERROR|TIMEOUT)" $(RATE_FORMAL_OUT)/sby.log; then \
	  echo "formal-rate: no assertion fails within 62 cycles of reset (bounded), every cover reached"; \
	  echo "PASS: formal-rate"; \
	else \
	  tail -n 20 $(RATE_FORMAL_OUT)/sby.log; \
	  echo "FAIL: formal-rate $$tasks of 2 tasks passed, see $(RATE_FORMAL_OUT)/sby.log"; exit 1; \
	fi

FORMAL_TARGETS += formal-rate
