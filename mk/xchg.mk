# CANDIDATE EXCHANGE PROOF
# Two exchange units of the small build connected as a ring of two chips
# (formal/xchg). The pairwise rules across both ends and the assertions of
# smp_xchg_chk on both units are proven by k-induction at depth 6, and a
# cover task reaches a crossing with both ends of both chips used.
BUILD ?= build
XCHG_SBY ?= sby
XCHG_OUT := $(BUILD)/formal-xchg

.PHONY: formal-xchg

formal-xchg:
	@rm -rf $(XCHG_OUT)
	@mkdir -p $(XCHG_OUT)
	@$(XCHG_SBY) -f --prefix $(XCHG_OUT)/xchg formal/xchg/xchg.sby > $(XCHG_OUT)/sby.log 2>&1; \
	grep -E "DONE|ERROR" $(XCHG_OUT)/sby.log; \
	tasks=$$(grep -c "DONE (PASS" $(XCHG_OUT)/sby.log); \
	if [ "$$tasks" -eq 2 ] && ! grep -qE "DONE \((FAIL|UNKNOWN|ERROR|TIMEOUT)" $(XCHG_OUT)/sby.log; then \
	  echo "formal-xchg: proven by k-induction at depth 6, cover reached"; \
	  echo "PASS: formal-xchg"; \
	else \
	  tail -n 20 $(XCHG_OUT)/sby.log; \
	  echo "FAIL: formal-xchg $$tasks of 2 tasks passed, see $(XCHG_OUT)/sby.log"; exit 1; \
	fi

FORMAL_TARGETS += formal-xchg
