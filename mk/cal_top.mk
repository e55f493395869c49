# CALIBRATION ENGINE AT THE TOP LEVEL
# The tests share the small testbench binary of mk/top.mk. This fragment is read
# before mk/top.mk, so it names that binary and the model itself.
CAL_TOP_OUT = $(BUILD)/verif
CAL_TOP_PYTHON ?= python3

# $(1) target, $(2) seed, $(3) test, $(4) watchdog cycles, $(5) model options,
# $(6) extra run arguments
define CAL_TOP_TEST
.PHONY: $(1) $(1)-build
$(1)-build: $(CAL_TOP_OUT)/small/Vtb_smp_top

$(1): $(1)-build $(wildcard dv/model/*.py)
	@rm -rf $(CAL_TOP_OUT)/$(1)
	@mkdir -p $(CAL_TOP_OUT)/$(1)
	@$(CAL_TOP_OUT)/small/Vtb_smp_top +verilator+rand+reset+2 +verilator+seed+$(2) +seed=$(2) \
	  +test=$(3) +watchdog=$(4) +logdir=$(CAL_TOP_OUT)/$(1) $(6) $(call COVER_FILE,$(1)) > $(CAL_TOP_OUT)/$(1)/sim.log 2>&1 || true
	@grep -E '^(ERROR|SIM-|caleng:|calerr:|corner:|map:|sweep:|%Error|%Warning)' $(CAL_TOP_OUT)/$(1)/sim.log || true
	@$(CAL_TOP_PYTHON) dv/model/smp_check.py $(CAL_TOP_OUT)/$(1) --name $(1) $(5)
endef

$(eval $(call CAL_TOP_TEST,test-top-cal-sweep,31,cal_sweep,3000000,--latency-label min --max-latency-ns 35))
$(eval $(call CAL_TOP_TEST,test-top-cal-phyreset,32,cal_phyreset,3000000,--require dontcare_link_unused))
$(eval $(call CAL_TOP_TEST,test-top-cal-corner,33,cal_corner,2000000,))
$(eval $(call CAL_TOP_TEST,test-top-cal-errors,34,cal_errors,3000000,))
$(eval $(call CAL_TOP_TEST,sweep-cal,35,cal_sweep,30000000,--latency-label min --max-latency-ns 35,+sweep_full))

TEST_TARGETS += test-top-cal-sweep test-top-cal-phyreset test-top-cal-corner test-top-cal-errors
