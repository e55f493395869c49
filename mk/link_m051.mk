# EQUIVALENCE OF MUTANT M051
# Both receiver types with the reset value of lrx_prbs_r mutated have the
# same outputs as the design after a reset, by eqy on the wrapper and script
# of formal-link-rx-eqv (formal/link_rx_eqv), which hold no mutant of their own.
BUILD ?= build
LINK_M051_EQY ?= eqy
LINK_M051_PYTHON ?= python3
LINK_M051_OUT := $(BUILD)/link/formal-link-rx-m051

.PHONY: formal-link-rx-m051

formal-link-rx-m051:
	@rm -rf $(LINK_M051_OUT)
	@mkdir -p $(LINK_M051_OUT)/mutant
	@ln -s $(CURDIR)/rtl $(LINK_M051_OUT)/rtl
	@ln -s $(CURDIR)/formal/link_rx_eqv $(LINK_M051_OUT)/eqv
	@$(LINK_M051_PYTHON) scripts/mutants.py apply --id M051 --out $(LINK_M051_OUT)/mutant/smp_link_rx.v
	@grep -q "lrx_prbs_r <= 1'b1;" $(LINK_M051_OUT)/mutant/smp_link_rx.v || \
	  { echo "FAIL: formal-link-rx-m051 mutation not found in the copy"; exit 1; }
	@cd $(LINK_M051_OUT) && for cand in 2 4; do \
	  start=$$(date +%s); \
	  sed "s/@NUM_CAND@/$$cand/" eqv/link_rx.eqy > link_rx_$$cand.eqy; \
	  $(LINK_M051_EQY) -f link_rx_$$cand.eqy > eqy_$$cand.log 2>&1; \
	  if grep -q "DONE (PASS, rc=0)" eqy_$$cand.log; then \
	    echo "formal-link-rx-m051: NUM_CAND $$cand equivalent ($$(( $$(date +%s) - start )) s)"; \
	  else \
	    tail -n 5 eqy_$$cand.log; echo "FAIL: formal-link-rx-m051 (NUM_CAND $$cand)"; exit 1; \
	  fi; \
	done; echo "PASS: formal-link-rx-m051"

FORMAL_TARGETS += formal-link-rx-m051
