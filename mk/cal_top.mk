# CALIBRATION ENGINE AT THE TOP LEVEL
# The tests share the testbench binaries of mk/top.mk. This fragment is read
# before mk/top.mk, so it names those binaries and the model itself.
CAL_TOP_OUT = $(BUILD)/verif
CAL_TOP_PYTHON ?= python3

# $(1) target, $(2) build (small or large), $(3) seed, $(4) test, $(5) watchdog
# cycles, $(6) model options, $(7) extra run arguments
define CAL_TOP_TEST
.PHONY: $(1) $(1)-build
$(1)-build: $(CAL_TOP_OUT)/$(2)/Vtb_smp_top

$(1): $(1)-build $(wildcard dv/model/*.py)
	@rm -rf $(CAL_TOP_OUT)/$(1)
	@mkdir -p $(CAL_TOP_OUT)/$(1)
	@$(CAL_TOP_OUT)/$(2)/Vtb_smp_top +verilator+rand+reset+2 +verilator+seed+$(3) +seed=$(3) \
	  +test=$(4) +watchdog=$(5) +logdir=$(CAL_TOP_OUT)/$(1) $(7) $(call COVER_FILE,$(1)) > $(CAL_TOP_OUT)/$(1)/sim.log 2>&1 || true
	@grep -E '^(ERROR|SIM-|caleng:|calerr:|corner:|map:|sweep:|recal:|rate:|%Error|%Warning)' $(CAL_TOP_OUT)/$(1)/sim.log || true
	@$(CAL_TOP_PYTHON) dv/model/smp_check.py $(CAL_TOP_OUT)/$(1) --name $(1) $(6)
endef

$(eval $(call CAL_TOP_TEST,test-top-cal-sweep,small,31,cal_sweep,3000000,--latency-label min --max-latency-ns 35))
$(eval $(call CAL_TOP_TEST,test-top-cal-phyreset,small,32,cal_phyreset,3000000,--require dontcare_link_unused))
$(eval $(call CAL_TOP_TEST,test-top-cal-corner,small,33,cal_corner,2000000,))
$(eval $(call CAL_TOP_TEST,test-top-cal-errors,small,34,cal_errors,3000000,))
$(eval $(call CAL_TOP_TEST,sweep-cal,small,35,cal_sweep,30000000,--latency-label min --max-latency-ns 35,+sweep_full))

# Large build: five selected links in test-top-cal-large, and every link in
# sweep-cal-large. A run over all 104 links takes about 27,000 crossings, and
# one batch of the sweep about ten minutes, so the sweep has one batch where
# sweep-cal has 20.
$(eval $(call CAL_TOP_TEST,test-top-cal-large,large,36,cal_large,150000,--latency-label min --max-latency-ns 35 --require calibrated_link_used))
$(eval $(call CAL_TOP_TEST,sweep-cal-large,large,37,cal_sweep,3000000,--latency-label min --max-latency-ns 35,+sweep_batches=1))

# 20 PHY resets per link after engine calibration of all 104 links, in both modes.
$(eval $(call CAL_TOP_TEST,sweep-cal-large-phyreset,large,38,cal_phyreset,3000000,--require dontcare_link_unused))
sweep-cal-large: sweep-cal-large-phyreset

# Errors, resets, software settings and corner cases of the engine on the large build, with
# selected links in all four CAL_SEL words. The admission probe at the end of a failed link
# runs on both builds.
$(eval $(call CAL_TOP_TEST,test-top-cal-errors-large,large,40,cal_errors_large,100000,))
$(eval $(call CAL_TOP_TEST,test-top-cal-corner-large,large,41,cal_corner_large,150000,))
$(eval $(call CAL_TOP_TEST,test-top-cal-admit-large,large,43,cal_admission,60000,))
$(eval $(call CAL_TOP_TEST,test-top-cal-admit,small,44,cal_admission,60000,))

# Selected links that wait for the engine stay in the trigger, and each leaves it only while
# under calibration. Every crossing of both runs is checked, on both builds.
CAL_WAIT_COVER := --require waiting_link_used,calibrating_link_left_out,calibrated_link_used
$(eval $(call CAL_TOP_TEST,test-top-cal-wait,small,48,cal_wait,60000,$(CAL_WAIT_COVER)))
$(eval $(call CAL_TOP_TEST,test-top-cal-wait-large,large,49,cal_wait,60000,$(CAL_WAIT_COVER)))

# Scan ages across the wrap of the frame age at ORBIT_LEN 16, both modes.
$(eval $(call CAL_TOP_TEST,test-top-cal-wrap,small,45,cal_wrap,3000000,--require scan_age_wrap))

TEST_TARGETS += test-top-cal-sweep test-top-cal-phyreset test-top-cal-corner test-top-cal-errors test-top-cal-large \
                test-top-cal-errors-large test-top-cal-corner-large test-top-cal-admit-large test-top-cal-admit \
                test-top-cal-wrap
# The large testbench runs slowest, about 1,000 cycles a second.
TEST_FIRST += test-top-cal-large test-top-cal-errors-large test-top-cal-corner-large test-top-cal-admit-large
TEST_TARGETS += test-top-cal-wait test-top-cal-wait-large
TEST_FIRST += test-top-cal-wait-large

# One link at a time recalibrated in target mode at the running TRIG_AGE, with traffic, L1As and the
# readout going, on both builds: a clean run, the PHY moved one word each way to a TRIG_AGE that the
# new window excludes (restored), and a masked link that fails as in release 1.0.
RECAL_CHECK := --constant-age --readout
RECAL_COVER := record_compared,event_checked,calibrated_link_used,calibrating_link_left_out,others_used_during_run
RECAL_COVER := $(RECAL_COVER),done_admitted_at_takeup,restore_predicted,restored_link_used,cal_last_restored
RECAL_COVER := $(RECAL_COVER),cal_last_failed_unrestored,failed_not_admitted_masked
$(eval $(call CAL_TOP_TEST,test-top-recal,small,60,recal,300000,$(RECAL_CHECK) --require $(RECAL_COVER),+ro_rate))
$(eval $(call CAL_TOP_TEST,test-top-recal-large,large,61,recal,200000,$(RECAL_CHECK) --require $(RECAL_COVER),+ro_rate))
TEST_TARGETS += test-top-recal test-top-recal-large
TEST_FIRST += test-top-recal-large

# A link held in reset is not up at take-up, so it ends LINK_ERRORS with MASK set and is
# not restored. A run after its reset ends DONE.
RECAL_DOWN_COVER := record_compared,event_checked,failed_not_admitted_masked,cal_last_failed_unrestored,done_not_admitted_at_takeup,others_used_during_run
$(eval $(call CAL_TOP_TEST,test-top-recal-down,small,63,recal_down,300000,$(RECAL_CHECK) --require $(RECAL_DOWN_COVER),+ro_rate))
TEST_TARGETS += test-top-recal-down

# Every link of the large build recalibrated in turn in operation. +recal_first and +recal_count
# in RECAL_SWEEP_ARGS run a part of it.
RECAL_SWEEP_ARGS ?=
RECAL_SWEEP_COVER := record_compared,event_checked,calibrated_link_used,done_admitted_at_takeup,others_used_during_run
$(eval $(call CAL_TOP_TEST,sweep-recal-large,large,62,recal_sweep,6000000,$(RECAL_CHECK) --require $(RECAL_SWEEP_COVER),+ro_rate $(RECAL_SWEEP_ARGS)))
sweep-cal-large: sweep-recal-large
