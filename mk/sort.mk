# SORTER UNIT TESTS AND PROOF
BUILD ?= build
SORT_TB := dv/unit/sort
SORT_RTL := rtl/smp_sort.v rtl/smp_sort_net.v
SORT_TB_SRC := $(SORT_TB)/smp_sort_tb.sv dv/checkers/smp_sort_chk.sv $(SORT_RTL)
SORT_XINGS_large := 4000
SORT_XINGS_small := 8000
SORT_SEED_large := 11
SORT_SEED_small := 12
SORT_RESETS_large := +reset0=2000 +reset1=3000
SORT_RESETS_small := +reset0=4000 +reset1=6000

# Verilator 5.052 drops the include-file waiver of rtl/lint/verilator.vlt for
# a module with a bound checker, so the testbench waives UNUSEDPARAM itself.
# make lint still checks the RTL without it. The error limit lets a checker
# assertion count and go on, and the testbench fails on the count.
SORT_VLT_FLAGS := -Wno-UNUSEDPARAM

# $(1) build
define SORT_TEST
$(BUILD)/test-sort-$(1)/stim.hex: $(SORT_TB)/smp_sort_ref.py mk/sort.mk
	@mkdir -p $(BUILD)/test-sort-$(1)
	$(PYTHON) $(SORT_TB)/smp_sort_ref.py $(subst NUM_BARREL=,--barrel ,$(subst NUM_ENDCAP=,--endcap ,$(PARAMS_$(1)))) \
	  --crossings $(SORT_XINGS_$(1)) --seed $(SORT_SEED_$(1)) --out $(BUILD)/test-sort-$(1)

$(eval $(call VLT_TEST,test-sort-$(1),smp_sort_tb,$(SORT_TB_SRC),\
  $(SORT_VLT_FLAGS) $(addprefix -G,$(PARAMS_$(1))) -GNX=$(SORT_XINGS_$(1)),\
  +verilator+error+limit+1000000 +name=test-sort-$(1) +stim=$(BUILD)/test-sort-$(1)/stim.hex +exp=$(BUILD)/test-sort-$(1)/exp.hex \
  +names=$(BUILD)/test-sort-$(1)/names.txt $(SORT_RESETS_$(1))))

test-sort-$(1): $(BUILD)/test-sort-$(1)/stim.hex
endef

$(eval $(call SORT_TEST,large))
$(eval $(call SORT_TEST,small))

# Exhaustive 0-1 check of the network tables
$(eval $(call VLT_TEST,test-sort-tables,smp_sort_net_tb,$(SORT_TB)/smp_sort_net_tb.sv rtl/smp_sort_net.v))

TEST_TARGETS += test-sort-large test-sort-small test-sort-tables

# Unbounded proof at 24 candidates to 4 outputs (k-induction) and a cover
# task that shows a full output list
.PHONY: formal-sort
formal-sort:
	@rm -rf $(BUILD)/formal-sort
	@mkdir -p $(BUILD)/formal-sort
	@$(SBY) -f --prefix $(BUILD)/formal-sort/sort formal/sort/smp_sort.sby > $(BUILD)/formal-sort/sby.log 2>&1; \
	grep -E "DONE|ERROR" $(BUILD)/formal-sort/sby.log; \
	tasks=$$(grep -c "DONE (PASS" $(BUILD)/formal-sort/sby.log); \
	if [ "$$tasks" -eq 2 ] && ! grep -qE "DONE \((FAIL|UNKNOWN|ERROR|TIMEOUT)" $(BUILD)/formal-sort/sby.log; then \
	  echo "PASS: formal-sort"; \
	else \
	  tail -n 20 $(BUILD)/formal-sort/sby.log; \
	  echo "FAIL: formal-sort $$tasks of 2 tasks passed, see $(BUILD)/formal-sort/sby.log"; exit 1; \
	fi

FORMAL_TARGETS += formal-sort
