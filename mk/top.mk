# TOP-LEVEL TESTS
# One testbench binary per build, shared by every test of that build. A run
# writes stim.log, tx.log and sim.log under build/verif/<target>/, then the
# reference model checks the TX frames. Usable alone with make -f mk/top.mk.
BUILD ?= build
TOP_OUT := $(BUILD)/verif
TOP_VERILATOR ?= $(or $(VERILATOR),bash scripts/vlt.sh)
TOP_PYTHON ?= python3
TOP_VLT_EXTRA ?=
# The generated C++ is compiled at -O1, its start-up code at -O0. This builds the large
# testbench in about a third of the time of the default -Os and it runs no slower.
TOP_VLT_FLAGS := --binary --timing -Wall --assert --x-assign unique --x-initial unique \
                 -MAKEFLAGS 'OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1' \
                 $(VLT_MUTANT_FLAGS) $(VLT_COVER_FLAGS) $(TOP_VLT_EXTRA) +incdir+rtl/include +incdir+dv/top rtl/lint/verilator.vlt
TOP_TB := dv/top/tb_smp_top.vlt dv/top/smp_tb_pkg.sv dv/top/smp_tb_if.sv dv/top/smp_tb_env_pkg.sv dv/top/smp_tb_link.sv \
          dv/top/smp_tb_txmon.sv dv/top/smp_tb_romon.sv dv/top/tb_smp_top.sv
TOP_TB_DEPS := $(TOP_TB) $(wildcard dv/top/*.svh) $(wildcard dv/checkers/smp_*_chk.sv dv/checkers/*.svh) \
               $(wildcard rtl/*.v rtl/include/*.vh rtl/*.f) $(wildcard dv/models/*.v)
TOP_PARAMS_small := -GNUM_BARREL=8 -GNUM_ENDCAP=16
# The large testbench is the longest build of make test, and the small one is
# shared by most of its runs, so both may take more Verilator jobs than the
# others.
TOP_JOBS_small = $(or $(VLT_JOBS_LONG),$(VLT_JOBS),0)
TOP_JOBS_large = $(or $(VLT_JOBS_LONG),$(VLT_JOBS),0)
TOP_PARAMS_large := -GNUM_BARREL=32 -GNUM_ENDCAP=72
TOP_MODEL := dv/model/smp_check.py
TOP_MODEL_DEPS := $(wildcard dv/model/*.py)

# Every test of a build shares one binary, and make test runs the tests in separate makes,
# so the build runs under a lock and is redone only if the first build left it stale.
$(TOP_OUT)/%/Vtb_smp_top: $(TOP_TB_DEPS) $(VLT_FLAGS_FILE)
	@mkdir -p $(TOP_OUT)
	@flock $(TOP_OUT)/$*.lock $(MAKE) -f mk/top.mk $(TOP_OUT)/$*/built.stamp \
	  TOP_VERILATOR='$(TOP_VERILATOR)' VLT_FLAGS_FILE='$(VLT_FLAGS_FILE)' TOP_VLT_EXTRA='$(TOP_VLT_EXTRA)' VLT_MUTANT_FLAGS='$(VLT_MUTANT_FLAGS)' VLT_COVER_FLAGS='$(VLT_COVER_FLAGS)'

$(TOP_OUT)/%/built.stamp: $(TOP_TB_DEPS) $(VLT_FLAGS_FILE)
	@mkdir -p $(@D)
	$(TOP_VERILATOR) $(TOP_VLT_FLAGS) -j $(TOP_JOBS_$*) $(TOP_PARAMS_$*) --top-module tb_smp_top -Mdir $(@D) \
	  -o Vtb_smp_top $(TOP_TB) -f rtl/smp_$*.f $(wildcard dv/models/*.v) \
	  $(wildcard dv/checkers/smp_*_chk.sv) > $(@D)/build.log 2>&1 || \
	  { tail -n 40 $(@D)/build.log; exit 1; }
	@touch $@

# $(1) target, $(2) build, $(3) seed, $(4) test, $(5) watchdog cycles,
# $(6) model options, $(7) extra run arguments
define TOP_TEST
.PHONY: $(1) $(1)-build
$(1)-build: $(TOP_OUT)/$(2)/Vtb_smp_top

$(1): $(1)-build $(TOP_MODEL_DEPS)
	@rm -rf $(TOP_OUT)/$(1)
	@mkdir -p $(TOP_OUT)/$(1)
	@$(TOP_OUT)/$(2)/Vtb_smp_top +verilator+rand+reset+2 +verilator+seed+$(3) +seed=$(3) \
	  +test=$(4) +watchdog=$(5) +logdir=$(TOP_OUT)/$(1) $(7) $(call COVER_FILE,$(1)) > $(TOP_OUT)/$(1)/sim.log 2>&1 || true
	@grep -E '^(ERROR|SIM-|cal:|map:|sweep:|oldest:|corner:|admit:|stopclk:|calerr:|rate:|sysreset:|hold:|%Error|%Warning)' \
	  $(TOP_OUT)/$(1)/sim.log || true
	@$(TOP_PYTHON) $(TOP_MODEL) $(TOP_OUT)/$(1) --name $(1) $(6)
endef

TOP_COVER_SORT := empty_crossing,all_equal_pt,equal_pt,over_16_candidates,tie_at_cut,full_output,overlap_veto,overlap_equal_pt,multiplicity_saturated

$(eval $(call TOP_TEST,test-top-e2e,small,11,e2e,400000,--constant-age --require $(TOP_COVER_SORT)))
$(eval $(call TOP_TEST,test-top-e2e-large,large,12,e2e_large,200000,--constant-age --require empty_crossing,all_equal_pt,over_16_candidates,tie_at_cut,full_output,overlap_veto,multiplicity_saturated))
$(eval $(call TOP_TEST,test-top-sweep,small,13,sweep,2000000,--latency-label min --max-latency-ns 35))
$(eval $(call TOP_TEST,test-top-phyreset,small,14,phyreset,600000,--constant-age --require dontcare_link_unused))
$(eval $(call TOP_TEST,test-top-corner,small,15,corner,600000,--constant-age --require overlap_equal_pt_barrel_endcap))
$(eval $(call TOP_TEST,test-top-errors,small,16,errors,600000,--require damaged_frame_dropped))
$(eval $(call TOP_TEST,test-top-resets,small,17,resets,800000,--constant-age))
$(eval $(call TOP_TEST,test-top-stopclk,small,18,stopclk,600000,))
$(eval $(call TOP_TEST,test-top-admit,small,19,admit,600000,))
$(eval $(call TOP_TEST,test-top-calerr,small,20,calerr,900000,))
$(eval $(call TOP_TEST,test-top-cfg-meet,small,23,cfg_meet,100000,))
$(eval $(call TOP_TEST,test-top-cfg-meet-large,large,24,cfg_meet,200000,))
$(eval $(call TOP_TEST,test-top-meet-link,small,25,meet_link,200000,))
$(eval $(call TOP_TEST,test-top-meet-link-cal,small,26,meet_link_cal,300000,))
$(eval $(call TOP_TEST,test-top-meet-link-large,large,27,meet_link,200000,))
$(eval $(call TOP_TEST,sweep,small,21,sweep,60000000,--latency-label min --max-latency-ns 35,+sweep_full))

.PHONY: test-top-model test-top-model-build
test-top-model-build:

test-top-model:
	@$(TOP_PYTHON) dv/model/test_smp_model.py
	@$(TOP_PYTHON) dv/model/test_smp_xchg_model.py
	@$(TOP_PYTHON) dv/model/test_smp_rate_model.py
	@$(TOP_PYTHON) dv/model/test_smp_spy_model.py

TEST_TARGETS += test-top-model test-top-e2e test-top-e2e-large test-top-sweep test-top-phyreset \
                test-top-corner test-top-errors test-top-resets test-top-stopclk test-top-admit \
                test-top-calerr
TEST_TARGETS += test-top-cfg-meet test-top-cfg-meet-large

# Isolation flags: every boundary kind and link type, partners below ISO_PT_MIN, vetoed or on
# links that are not used, and table and ISO_PT_MIN writes completing in every cycle
TOP_ISO_NONE :=
TOP_ISO_COMMA := ,
TOP_ISO_WRITES := $(foreach c,0 1 2 3 4 5 6 7 8 9 10,iso_write_used_cycle_$(c) iso_write_held_cycle_$(c))
TOP_COVER_ISO := iso_boundary_barrel,iso_boundary_endcap,iso_boundary_barrel_endcap,iso_self_barrel,iso_self_endcap,$\
                 iso_self_barrel_same,iso_self_endcap_same,iso_partner_below_min,iso_partner_vetoed,$\
                 iso_flag_on_vetoed,iso_pt_min_zero,iso_partner_dropped,damaged_frame_dropped,overlap_veto,$\
                 $(subst $(TOP_ISO_NONE) ,$(TOP_ISO_COMMA),$(TOP_ISO_WRITES))
$(eval $(call TOP_TEST,test-top-iso,small,71,iso,400000,--constant-age --require $(TOP_COVER_ISO)))
$(eval $(call TOP_TEST,test-top-iso-large,large,72,iso_large,250000,--constant-age --require $(TOP_COVER_ISO)))
TEST_TARGETS += test-top-iso test-top-iso-large

# Requests that meet on the timing unit, on frame lock and at the release of rst_sys_n
$(eval $(call TOP_TEST,test-top-meet-bcload,small,51,meet_bcload,80000,--constant-age))
$(eval $(call TOP_TEST,test-top-meet-bcload-mid,small,54,meet_bcload_mid,80000,--constant-age))
$(eval $(call TOP_TEST,test-top-meet-lockloss,small,52,meet_lockloss,80000,--constant-age))
$(eval $(call TOP_TEST,test-top-meet-release,small,53,meet_release,50000,--constant-age))
TEST_TARGETS += test-top-meet-bcload test-top-meet-bcload-mid test-top-meet-lockloss test-top-meet-release
TEST_TARGETS += test-top-meet-link test-top-meet-link-cal test-top-meet-link-large

# A register of every region of the map written and read in the first cycle after a release of
# rst_sys_n. A new region adds its name here and in the model's region list.
TOP_FIRST_REGIONS := global link calib l1 overlap isolation cross_chip rate spy spy_window
TOP_COVER_FIRST := $(subst $(TOP_ISO_NONE) ,$(TOP_ISO_COMMA),$(addprefix first_access_after_reset_,$(TOP_FIRST_REGIONS) \
                   $(addsuffix _read,$(TOP_FIRST_REGIONS)) $(addsuffix _write,$(TOP_FIRST_REGIONS))))
$(eval $(call TOP_TEST,test-top-first-access,small,57,first_access,80000,--require $(TOP_COVER_FIRST)))
$(eval $(call TOP_TEST,test-top-first-access-large,large,58,first_access,80000,--require $(TOP_COVER_FIRST)))
TEST_TARGETS += test-top-first-access test-top-first-access-large

# rst_sys_n in mid-traffic with every link up, and with a barrel and an endcap link held in
# lnk_rst_n across the release: flags, irq and LNK_COUNT from the first cycle after the release.
# Then LNK_COUNT read around the assertion of a link reset, one sample edge per case.
TOP_COVER_SYSRESET := count_read_zero_after_system_reset,first_access_after_reset_global_read
$(eval $(call TOP_TEST,test-top-sysreset-flags,small,73,sysreset_flags,60000,--constant-age --require $(TOP_COVER_SYSRESET)))
$(eval $(call TOP_TEST,test-top-sysreset-flags-large,large,74,sysreset_flags,60000,--constant-age --require $(TOP_COVER_SYSRESET)))
$(eval $(call TOP_TEST,test-top-count-hold,small,75,count_hold,60000,--constant-age --require count_read_held_across_link_reset))
$(eval $(call TOP_TEST,test-top-count-hold-large,large,76,count_hold,60000,--constant-age --require count_read_held_across_link_reset))
TEST_TARGETS += test-top-sysreset-flags test-top-sysreset-flags-large test-top-count-hold test-top-count-hold-large

# The large testbench takes the longest to build.
TEST_FIRST += test-top-e2e-large test-top-cfg-meet-large


# CANDIDATE EXCHANGE
# Two small-build chips whose exchange ports are joined through a board model. A run writes the
# logs of each chip under chip0/ and chip1/ of its folder, and the model checks each chip.
TOP_RING_TB := $(TOP_TB) dv/top/tb_smp_ring.vlt dv/top/tb_smp_ring.sv
# Its C++ is about twice that of the small testbench, so make test gives it the jobs of an
# ordinary build rather than those of the long ones.
TOP_JOBS_ring = $(or $(VLT_JOBS),0)

$(TOP_OUT)/ring/Vtb_smp_ring: $(TOP_TB_DEPS) dv/top/tb_smp_ring.vlt dv/top/tb_smp_ring.sv $(VLT_FLAGS_FILE)
	@mkdir -p $(TOP_OUT)
	@flock $(TOP_OUT)/ring.lock $(MAKE) -f mk/top.mk $(TOP_OUT)/ring/ring.stamp \
	  TOP_VERILATOR='$(TOP_VERILATOR)' VLT_FLAGS_FILE='$(VLT_FLAGS_FILE)' TOP_VLT_EXTRA='$(TOP_VLT_EXTRA)' VLT_MUTANT_FLAGS='$(VLT_MUTANT_FLAGS)' VLT_COVER_FLAGS='$(VLT_COVER_FLAGS)'

$(TOP_OUT)/ring/ring.stamp: $(TOP_TB_DEPS) dv/top/tb_smp_ring.vlt dv/top/tb_smp_ring.sv $(VLT_FLAGS_FILE)
	@mkdir -p $(@D)
	$(TOP_VERILATOR) $(TOP_VLT_FLAGS) -j $(TOP_JOBS_ring) $(TOP_PARAMS_small) --top-module tb_smp_ring -Mdir $(@D) \
	  -o Vtb_smp_ring $(TOP_RING_TB) -f rtl/smp_small.f $(wildcard dv/models/*.v) \
	  $(wildcard dv/checkers/smp_*_chk.sv) > $(@D)/build.log 2>&1 || \
	  { tail -n 40 $(@D)/build.log; exit 1; }
	@touch $@

# $(1) target, $(2) seed, $(3) test, $(4) watchdog cycles, $(5) model options, $(6) extra run
# arguments. Both chips print to one sim.log, which each chip folder gets a copy of.
define TOP_RING_TEST
.PHONY: $(1) $(1)-build
$(1)-build: $(TOP_OUT)/ring/Vtb_smp_ring

$(1): $(1)-build $(TOP_MODEL_DEPS)
	@rm -rf $(TOP_OUT)/$(1)
	@mkdir -p $(TOP_OUT)/$(1)/chip0 $(TOP_OUT)/$(1)/chip1
	@$(TOP_OUT)/ring/Vtb_smp_ring +verilator+rand+reset+2 +verilator+seed+$(2) +seed=$(2) \
	  +test=$(3) +watchdog=$(4) +logdir=$(TOP_OUT)/$(1) $(6) $(call COVER_FILE,$(1)) > $(TOP_OUT)/$(1)/sim.log 2>&1 || true
	@grep -E '^(ERROR|SIM-|xchg:|%Error|%Warning)' $(TOP_OUT)/$(1)/sim.log || true
	@status=0; for chip in 0 1; do \
	  cp $(TOP_OUT)/$(1)/sim.log $(TOP_OUT)/$(1)/chip$$$$chip/sim.log; \
	  $(TOP_PYTHON) $(TOP_MODEL) $(TOP_OUT)/$(1)/chip$$$$chip --name $(1).chip$$$$chip $(5) || status=1; \
	done; exit $$$$status
endef

TOP_XCH_ENDS = $(foreach e,xl xu,$(addprefix xch_$(e)_,$(1)))
TOP_XCH_LIST = $(subst $(TOP_ISO_NONE) ,$(TOP_ISO_COMMA),$(strip $(1)))
TOP_XCH_TRAFFIC := $(call TOP_XCH_ENDS,used veto not_iso) xch_xl_tie_kept xch_xu_tie_lost
TOP_XCH_FAULTS := $(call TOP_XCH_ENDS,bad_mark bad_bcid bad_capture bad_crc disabled multi_entry) \
                  xch_cnt_xl_read_nonzero xch_cnt_xu_read_nonzero xch_sticky_read_set xch_irq_status_read_set
TOP_COVER_XCH_RING := $(call TOP_XCH_LIST,$(TOP_XCH_TRAFFIC))
TOP_COVER_XCH_CASES := $(call TOP_XCH_LIST,$(TOP_XCH_TRAFFIC) $(TOP_XCH_FAULTS) $(call TOP_XCH_ENDS,first_crossing) \
                       $(foreach c,0 1 2 3 4 5 6 7 8 9 10,xch_write_used_cycle_$(c) xch_write_held_cycle_$(c)))
TOP_COVER_XCH_LARGE := $(call TOP_XCH_LIST,$(TOP_XCH_TRAFFIC) $(TOP_XCH_FAULTS))

$(eval $(call TOP_RING_TEST,test-top-xchg-ring,81,xchg_ring,80000,--constant-age --readout --require $(TOP_COVER_XCH_RING)))
# The strobe of one chip moves by a cycle in the cases, which moves the crossing that the
# model counts frame ages from, so the ages are not compared there.
$(eval $(call TOP_RING_TEST,test-top-xchg-cases,82,xchg_cases,80000,--readout --require $(TOP_COVER_XCH_CASES)))
$(eval $(call TOP_TEST,test-top-xchg-large,large,83,xchg_large,80000,--constant-age --readout --require $(TOP_COVER_XCH_LARGE)))
TEST_TARGETS += test-top-xchg-ring test-top-xchg-cases test-top-xchg-large
TEST_FIRST += test-top-xchg-cases

# Exchange flags, XCH_CNT and irq: bad words of each cause under each IRQ_MASK setting, XCH_CNT
# clears meeting a count, and accesses in the first cycle after the system reset of one chip. The
# cases run in the binaries of the tests above, chosen by +xchg_flags.
TOP_XCH_IRQ = $(foreach c,$(1),irq_rise_$(c) irq_masked_$(c)) irq_fall \
              cnt_clear_meets_setup cnt_clear_meets_access cnt_clear_meets_completing
TOP_COVER_XCH_FLAGS := $(call TOP_XCH_LIST,$(call TOP_XCH_ENDS,$(call TOP_XCH_IRQ,reset flip disabled) \
                       first_ignored tx_first_launch) xch_irq_cycles xch_first_cycle_cfg xch_first_cycle_cnt \
                       xch_first_cycle_table)
TOP_COVER_XCH_FLAGS_LARGE := $(call TOP_XCH_LIST,$(call TOP_XCH_ENDS,$(call TOP_XCH_IRQ,reset flip)) xch_irq_cycles)

$(eval $(call TOP_RING_TEST,test-top-xchg-flags,84,xchg_cases,80000,--require $(TOP_COVER_XCH_FLAGS),+xchg_flags))

# Fragments read before this one queue their TOP_RING_TEST calls in TOP_RING_LATE_RULES.
$(foreach rules,$(TOP_RING_LATE_RULES),$(eval $(value $(rules))))
$(eval $(call TOP_TEST,test-top-xchg-flags-large,large,85,xchg_large,80000,--require $(TOP_COVER_XCH_FLAGS_LARGE),+xchg_flags))
TEST_TARGETS += test-top-xchg-flags test-top-xchg-flags-large

# Fragments read before this one queue their TOP_TEST and TOP_RING_TEST calls in TOP_LATE_RULES.
$(foreach rules,$(TOP_LATE_RULES),$(eval $(value $(rules))))
