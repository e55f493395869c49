# PRBS CHECKER AT THE TOP LEVEL
# The tests share the testbench binaries of mk/top.mk, which is read after this
# fragment, so the rules are queued in TOP_LATE_RULES. Each run is checked twice:
# smp_check.py takes the TX frames and the readout, and smp_prbs_model.py the
# errored-word counts and the time base against the sender record. The second
# prints the final line. The cover lines of the receiver and buffer
# checkers go to the log of the target.
PRBS_TOP_PYTHON ?= python3
PRBS_COVER := record_compared,event_checked,prbs_link_left_out,prbs_change_crossing
# Link resets that the mode-change bounds place before or after the link leaves PRBS mode
PRBS_RESET_COVER := prbs_reset_before_mode_change,prbs_reset_after_mode_change

# $(1) target, $(2) build, $(3) seed, $(4) test, $(5) watchdog cycles, $(6) extra run arguments,
# $(7) options of the PRBS model
define PRBS_TOP_TEST
.PHONY: $(1) $(1)-build
$(1)-build: $$(TOP_OUT)/$(2)/Vtb_smp_top

$(1): $(1)-build $$(TOP_MODEL_DEPS)
	@rm -rf $$(TOP_OUT)/$(1)
	@mkdir -p $$(TOP_OUT)/$(1)
	@$$(TOP_OUT)/$(2)/Vtb_smp_top +verilator+rand+reset+2 +verilator+seed+$(3) +seed=$(3) \
	  +test=$(4) +watchdog=$(5) +logdir=$$(TOP_OUT)/$(1) +ro_rate $(6) $$(call COVER_FILE,$(1)) \
	  > $$(TOP_OUT)/$(1)/sim.log 2>&1 || true
	@grep -E '^(ERROR|SIM-|prbs:|cover: (status_|mode_change_)|%Error|%Warning)' $$(TOP_OUT)/$(1)/sim.log || true
	@$$(PRBS_TOP_PYTHON) dv/model/smp_check.py $$(TOP_OUT)/$(1) --name $(1)-frames --constant-age --readout \
	  --require $$(PRBS_COVER)
	@$$(PRBS_TOP_PYTHON) dv/model/smp_prbs_model.py $$(TOP_OUT)/$(1) --name $(1) $(7)
endef

define PRBS_TOP_RULES
$(eval $(call PRBS_TOP_TEST,test-top-prbs,small,61,prbs,60000))
$(eval $(call PRBS_TOP_TEST,test-top-prbs-large,large,62,prbs_large,80000))
$(eval $(call PRBS_TOP_TEST,test-top-prbs-reset,small,63,prbs,60000,+prbs_reset,--require $(PRBS_RESET_COVER)))
$(eval $(call PRBS_TOP_TEST,test-top-prbs-reset-large,large,64,prbs_large,80000,+prbs_reset,--require $(PRBS_RESET_COVER)))
endef
TOP_LATE_RULES += PRBS_TOP_RULES

TEST_TARGETS += test-top-prbs test-top-prbs-large test-top-prbs-reset test-top-prbs-reset-large
