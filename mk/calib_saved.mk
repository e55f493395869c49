# EQUIVALENCE OF MUTANTS M056 AND M057
# The two-link calibration engine and its copy with the reset value of
# cal_saved_bcid_ofs_r (M056) or cal_saved_offset_r (M057) mutated have the
# same outputs in every cycle after a reset, by k-induction on a miter of
# both copies (formal/calib_saved).
BUILD ?= build
CALIB_SAVED_SBY ?= sby

# $(1) mutant, $(2) target, $(3) mutated line of the copy
define CALIB_SAVED_PROOF
.PHONY: $(2)

$(2):
	@rm -rf $(BUILD)/calib/$(2)
	@mkdir -p $(BUILD)/calib/$(2)
	@ln -s $(CURDIR)/rtl $(BUILD)/calib/$(2)/rtl
	@cp formal/calib_saved/saved.sby formal/calib_saved/smp_calib_saved_fv.sv $(BUILD)/calib/$(2)/
	@python3 scripts/mutants.py apply --id $(1) --out $(BUILD)/calib/$(2)/smp_calib_mutant.v
	@sed -i 's/^module smp_calib #/module smp_calib_mutant #/' $(BUILD)/calib/$(2)/smp_calib_mutant.v
	@grep -q '^module smp_calib_mutant #' $(BUILD)/calib/$(2)/smp_calib_mutant.v || \
	  { echo "FAIL: $(2) module of the mutant copy not renamed"; exit 1; }
	@grep -qF "$(3)" $(BUILD)/calib/$(2)/smp_calib_mutant.v || \
	  { echo "FAIL: $(2) mutation not found in the copy"; exit 1; }
	@cd $(BUILD)/calib/$(2) && $(CALIB_SAVED_SBY) -f saved.sby > sby.log 2>&1; \
	secs=$$$$(sed -n 's/.*summary: Elapsed clock time.*(\([0-9]*\)).*/\1/p' sby.log); \
	if grep -q "DONE (PASS, rc=0)" sby.log; then \
	  echo "$(2): proven by k-induction at depth 2 ($$$$secs s)"; \
	  echo "PASS: $(2)"; \
	else \
	  tail -n 5 sby.log; echo "FAIL: $(2)"; exit 1; \
	fi

FORMAL_TARGETS += $(2)
endef

$(eval $(call CALIB_SAVED_PROOF,M056,formal-calib-m056,cal_saved_bcid_ofs_r <= 12'd1;))
$(eval $(call CALIB_SAVED_PROOF,M057,formal-calib-m057,cal_saved_offset_r <= 3'd1;))
