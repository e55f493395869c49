# EQUIVALENCE OF MUTANT M030
# Both monitor types (NUM_CAND 2 and 4) with the reset value of
# fmn_latch_bcid_r mutated have the same outputs as the design after a reset,
# by eqy on formal/frame_mon_eqv, which holds no mutant of its own.
BUILD ?= build
FMN_M030_EQY ?= eqy
FMN_M030_PYTHON ?= python3
FMN_M030_OUT := $(BUILD)/link/formal-frame-mon-m030

.PHONY: formal-frame-mon-m030

formal-frame-mon-m030:
	@rm -rf $(FMN_M030_OUT)
	@mkdir -p $(FMN_M030_OUT)/mutant
	@ln -s $(CURDIR)/rtl $(FMN_M030_OUT)/rtl
	@ln -s $(CURDIR)/formal/frame_mon_eqv $(FMN_M030_OUT)/eqv
	@$(FMN_M030_PYTHON) scripts/mutants.py apply --id M030 --out $(FMN_M030_OUT)/mutant/smp_frame_mon.v
	@grep -q "fmn_latch_bcid_r <= 12'd1;" $(FMN_M030_OUT)/mutant/smp_frame_mon.v || \
	  { echo "FAIL: formal-frame-mon-m030 mutation not found in the copy"; exit 1; }
	@cd $(FMN_M030_OUT) && for cand in 2 4; do \
	  start=$$(date +%s); \
	  sed "s/@NUM_CAND@/$$cand/" eqv/frame_mon.eqy > frame_mon_$$cand.eqy; \
	  $(FMN_M030_EQY) -f frame_mon_$$cand.eqy > eqy_$$cand.log 2>&1; \
	  if grep -q "DONE (PASS, rc=0)" eqy_$$cand.log; then \
	    echo "formal-frame-mon-m030: NUM_CAND $$cand equivalent ($$(( $$(date +%s) - start )) s)"; \
	  else \
	    tail -n 5 eqy_$$cand.log; echo "FAIL: formal-frame-mon-m030 (NUM_CAND $$cand)"; exit 1; \
	  fi; \
	done; echo "PASS: formal-frame-mon-m030"

FORMAL_TARGETS += formal-frame-mon-m030
