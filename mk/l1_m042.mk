# EQUIVALENCE OF MUTANT M042
# The level-1 unit and its copy with the reset value of l1_ecc_wr_q mutated
# have the same outputs in every cycle after a reset, by k-induction on a
# miter of both copies at a pipeline of 8 crossings (formal/l1_m042).
BUILD ?= build
L1_M042_SBY ?= sby
L1_M042_OUT := $(BUILD)/l1/formal-l1-m042

.PHONY: formal-l1-m042

formal-l1-m042:
	@rm -rf $(L1_M042_OUT)
	@mkdir -p $(L1_M042_OUT)
	@ln -s $(CURDIR)/rtl $(L1_M042_OUT)/rtl
	@ln -s $(CURDIR)/formal $(L1_M042_OUT)/formal
	@cp formal/l1_m042/m042.sby formal/l1_m042/smp_l1_m042_fv.sv $(L1_M042_OUT)/
	@python3 scripts/mutants.py apply --id M042 --out $(L1_M042_OUT)/smp_l1_m042.v
	@sed -i 's/^module smp_l1 #/module smp_l1_m042 #/' $(L1_M042_OUT)/smp_l1_m042.v
	@grep -q '^module smp_l1_m042 #' $(L1_M042_OUT)/smp_l1_m042.v || \
	  { echo "FAIL: formal-l1-m042 module of the mutant copy not renamed"; exit 1; }
	@grep -q "l1_ecc_wr_q <= 1'b1;" $(L1_M042_OUT)/smp_l1_m042.v || \
	  { echo "FAIL: formal-l1-m042 mutation not found in the copy"; exit 1; }
	@cd $(L1_M042_OUT) && $(L1_M042_SBY) -f m042.sby > sby.log 2>&1; \
	secs=$$(sed -n 's/.*summary: Elapsed clock time.*(\([0-9]*\)).*/\1/p' sby.log); \
	if grep -q "DONE (PASS, rc=0)" sby.log; then \
	  echo "formal-l1-m042: proven by k-induction at depth 2 ($$secs s)"; \
	  echo "PASS: formal-l1-m042"; \
	else \
	  tail -n 5 sby.log; echo "FAIL: formal-l1-m042"; exit 1; \
	fi

FORMAL_TARGETS += formal-l1-m042
