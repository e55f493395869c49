# SYNCHRONIZER RESOLUTION
# The small testbench is built a second time with dv/models/meta/smp_sync.v in
# place of rtl/smp_sync.v. Its first register takes an input that changed in
# the window before the edge old or new at random from the seed. The engine
# calibration tests run on it, and dv/model/smp_meta_check.py fails a run in
# which the pulse synchronizers did not resolve both ways, during calibration
# and in operation. This fragment is read before mk/top.mk, so its rules are
# queued in TOP_LATE_RULES.
META_MODEL := dv/models/meta/smp_sync.v
META_CHECK := dv/model/smp_meta_check.py

# $(1) target, $(2) seed, $(3) test, $(4) watchdog cycles, $(5) model options,
# $(6) resolution check options, $(7) extra run arguments
define META_TEST
.PHONY: $(1) $(1)-build
$(1)-build: $(TOP_OUT)/small_meta/Vtb_smp_top

$(1): $(1)-build $(TOP_MODEL_DEPS)
	@rm -rf $(TOP_OUT)/$(1)
	@mkdir -p $(TOP_OUT)/$(1)
	@$(TOP_OUT)/small_meta/Vtb_smp_top +verilator+rand+reset+2 +verilator+seed+$(2) +seed=$(2) \
	  +test=$(3) +watchdog=$(4) +logdir=$(TOP_OUT)/$(1) $(7) $(call COVER_FILE,$(1)) > $(TOP_OUT)/$(1)/sim.log 2>&1 || true
	@grep -E '^(ERROR|SIM-|caleng:|corner:|map:|sweep:|%Error|%Warning)' $(TOP_OUT)/$(1)/sim.log || true
	@status=0; \
	  $(TOP_PYTHON) $(META_CHECK) $(TOP_OUT)/$(1) --name $(1) $(6) || status=1; \
	  $(TOP_PYTHON) $(TOP_MODEL) $(TOP_OUT)/$(1) --name $(1) $(5) || status=1; \
	  exit $$$$status
endef

define META_RULES
$(TOP_OUT)/small_meta/Vtb_smp_top: $(TOP_TB_DEPS) rtl/smp_small.f $(META_MODEL) $(VLT_FLAGS_FILE)
	@mkdir -p $(TOP_OUT)
	@flock $(TOP_OUT)/small_meta.lock $(MAKE) $(TOP_OUT)/small_meta/built.stamp

# The file list is the small list with the one file swapped.
$(TOP_OUT)/small_meta/built.stamp: $(TOP_TB_DEPS) rtl/smp_small.f $(META_MODEL) $(VLT_FLAGS_FILE)
	@mkdir -p $(@D)
	@sed 's#^rtl/smp_sync.v$$#$(META_MODEL)#' rtl/smp_small.f > $(@D)/smp_small_meta.f
	@grep -qx '$(META_MODEL)' $(@D)/smp_small_meta.f || \
	  { echo "FAIL: rtl/smp_small.f does not name rtl/smp_sync.v"; exit 1; }
	$(TOP_VERILATOR) $(TOP_VLT_FLAGS) -j $(TOP_JOBS_small) $(TOP_PARAMS_small) --top-module tb_smp_top -Mdir $(@D) \
	  -o Vtb_smp_top $(TOP_TB) -f $(@D)/smp_small_meta.f $(wildcard dv/models/*.v) \
	  $(wildcard dv/checkers/smp_*_chk.sv) > $(@D)/build.log 2>&1 || \
	  { tail -n 40 $(@D)/build.log; exit 1; }
	@touch $@

$(eval $(call META_TEST,test-top-meta-sweep,51,cal_sweep,3000000,--latency-label min --max-latency-ns 35,--require cal$(comma)run))
$(eval $(call META_TEST,test-top-meta-phyreset,56,meta_phyreset,3000000,--require dontcare_link_unused,--require cal$(comma)run))
$(eval $(call META_TEST,test-top-meta-corner,53,meta_corner,3000000,,--require cal$(comma)run))
$(eval $(call META_TEST,test-top-meta-pulse-path,54,meta_pulse_path,3000000,--require dontcare_link_unused,--require cal$(comma)run$(comma)budget,+meta_window_ps=300))
$(eval $(call META_TEST,sweep-cal-meta-sweep,55,cal_sweep,30000000,--latency-label min --max-latency-ns 35,--require cal$(comma)run,+sweep_full))
$(eval $(call META_TEST,sweep-cal-meta-phyreset,52,meta_phyreset,3000000,--require dontcare_link_unused,--require cal$(comma)run))
$(eval $(call META_TEST,sweep-cal-meta-corner,57,meta_corner,3000000,,--require cal$(comma)run))
endef
TOP_LATE_RULES += META_RULES

comma := ,

# The window of test-top-meta-pulse-path is the 0.30 ns pulse path limit. The
# limit includes the setup time of the first synchronizer register, so a link
# edge 0.30 ns or more after the strobe edge always takes the pulse, and links
# 0 and 1 UI after a word edge may take it one edge later.
TEST_TARGETS += test-top-meta-sweep test-top-meta-phyreset test-top-meta-corner test-top-meta-pulse-path

# Full runs on the model, behind sweep-cal.
.PHONY: sweep-cal-meta
sweep-cal-meta: sweep-cal-meta-sweep sweep-cal-meta-phyreset sweep-cal-meta-corner
sweep-cal: sweep-cal-meta
