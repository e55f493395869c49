# EQUIVALENCE OF MUTANT M066
# The register file and its copy with the reset value of sel_iso_r mutated
# have the same outputs in every cycle after a reset, by k-induction on a
# miter of both copies at the small build (formal/regs_m066).
BUILD ?= build
REGS_M066_SBY ?= sby
REGS_M066_OUT := $(BUILD)/timregs/formal-regs-m066

.PHONY: formal-regs-m066

formal-regs-m066:
	@rm -rf $(REGS_M066_OUT)
	@mkdir -p $(REGS_M066_OUT)
	@ln -s $(CURDIR)/rtl $(REGS_M066_OUT)/rtl
	@cp formal/regs_m066/m066.sby formal/regs_m066/smp_regs_m066_fv.sv $(REGS_M066_OUT)/
	@python3 scripts/mutants.py apply --id M066 --out $(REGS_M066_OUT)/smp_regs_m066.v
	@sed -i 's/^module smp_regs #/module smp_regs_m066 #/' $(REGS_M066_OUT)/smp_regs_m066.v
	@grep -q '^module smp_regs_m066 #' $(REGS_M066_OUT)/smp_regs_m066.v || \
	  { echo "FAIL: formal-regs-m066 module of the mutant copy not renamed"; exit 1; }
	@grep -q "sel_iso_r <= 1'b1;" $(REGS_M066_OUT)/smp_regs_m066.v || \
	  { echo "FAIL: formal-regs-m066 mutation not found in the copy"; exit 1; }
	@cd $(REGS_M066_OUT) && $(REGS_M066_SBY) -f m066.sby > sby.log 2>&1; \
	secs=$$(sed -n 's/.*summary: Elapsed clock time.*(\([0-9]*\)).*/\1/p' sby.log); \
	if grep -q "DONE (PASS, rc=0)" sby.log; then \
	  echo "formal-regs-m066: proven by k-induction at depth 2 ($$secs s)"; \
	  echo "PASS: formal-regs-m066"; \
	else \
	  tail -n 5 sby.log; echo "FAIL: formal-regs-m066"; exit 1; \
	fi

FORMAL_TARGETS += formal-regs-m066
