# RATE COUNTERS AT THE TOP LEVEL
# The tests share the testbench binaries of mk/top.mk, which is read after this fragment, so the
# rules are queued in TOP_LATE_RULES. smp_check.py checks the TX frames and the readout as in every
# run, and every rate register, counter, flag and the irq pin against smp_rate_model.py.
RATE_NONE :=
RATE_COMMA := ,
RATE_LIST = $(subst $(RATE_NONE) ,$(RATE_COMMA),$(strip $(1)))
RATE_CYCLES := 0 1 2 3 4 5 6 7 8 9 10
RATE_LATE := 1 2 3 4 5 6 7 8 9 10

RATE_COVER_COUNT := rate_boundary_taken rate_interval_one_orbit rate_interval_two_orbits rate_hold_extension \
                    rate_snapshot_exact rate_group_one_snapshot rate_cnt_compared rate_thresholds_all \
                    rate_removed_read_nonzero rate_removed_one_read_nonzero rate_removed_many_read_nonzero \
                    rate_not_iso_read_nonzero rate_pt_read_nonzero rate_xings_read rate_sticky_ready_read_set \
                    rate_irq_high rate_irq_low
RATE_COVER := $(call RATE_LIST,$(RATE_COVER_COUNT) rate_read_spans_publish rate_cfg_refused rate_link_change \
                overlap_veto)
RATE_COVER_RING := $(call RATE_LIST,$(RATE_COVER_COUNT) rate_xl_used_read_nonzero rate_xu_used_read_nonzero \
                     xch_xl_veto xch_xu_veto)
RATE_COVER_MEET := $(call RATE_LIST,$(foreach f,orbits link hold en,$(foreach c,$(RATE_CYCLES),rate_meet_$(f)_cycle_$(c)) \
                     $(foreach c,$(RATE_LATE),rate_meet_$(f)_late_cycle_$(c))) \
                     $(foreach c,$(RATE_CYCLES),rate_meet_snap_cycle_$(c)) $(foreach c,$(RATE_LATE),rate_meet_snap_late_cycle_$(c)) \
                     rate_hold_kept rate_hold_extension rate_disable_drop rate_snap_end rate_link_change rate_pt_read_nonzero)
RATE_COVER_SNAP := $(call RATE_LIST,rate_snap_ignored rate_snap_merged rate_orbits_zero rate_snap_end \
                     rate_group_one_snapshot rate_snapshot_exact rate_hold_extension rate_disable_snap_cleared \
                     rate_cleared_snap_full_interval)
RATE_COVER_BCR := $(call RATE_LIST,rate_boundary_skipped rate_sticky_skipped_read_set rate_snapshot_exact \
                    rate_skipped_bcr_in_phase rate_skipped_bcr_out_of_phase rate_skipped_no_bcr \
                    rate_snapshot_exact_no_bcr rate_irq_high)
RATE_COVER_IDLE := $(call RATE_LIST,rate_idle_entry_matched rate_idle_entry_side_a rate_idle_entry_side_b \
                     rate_idle_entry_beside_traffic rate_snapshot_exact rate_removed_read_nonzero)
RATE_COVER_RESET := $(call RATE_LIST,rate_reset_access_r_6000 rate_reset_access_r_6008 rate_reset_access_r_600c \
                      rate_reset_access_r_6010 rate_reset_access_r_6004 rate_reset_access_r_cnt \
                      rate_reset_access_w_6010 rate_reset_access_w_6004 rate_reset_access_w_6000 \
                      rate_snapshot_exact)
RATE_COVER_FULL := $(call RATE_LIST,rate_interval_two_orbits rate_snapshot_exact rate_snapshot_exact_full \
                     rate_thresholds_all)

define RATE_TOP_RULES
$(eval $(call TOP_TEST,test-top-rate,small,91,rate,400000,--constant-age --readout --require $(RATE_COVER)))
$(eval $(call TOP_TEST,test-top-rate-large,large,92,rate,400000,--constant-age --readout --require $(RATE_COVER)))
$(eval $(call TOP_RING_TEST,test-top-rate-ring,93,rate_ring,400000,--constant-age --readout --require $(RATE_COVER_RING)))
$(eval $(call TOP_TEST,test-top-rate-meet,small,94,rate_meet,800000,--constant-age --readout --require $(RATE_COVER_MEET)))
$(eval $(call TOP_TEST,test-top-rate-meet-large,large,95,rate_meet,800000,--constant-age --readout --require $(RATE_COVER_MEET)))
$(eval $(call TOP_TEST,test-top-rate-snap,small,96,rate_snap,400000,--constant-age --readout --require $(RATE_COVER_SNAP)))
$(eval $(call TOP_TEST,test-top-rate-bcr,small,97,rate_bcr,400000,--readout --require $(RATE_COVER_BCR)))
$(eval $(call TOP_TEST,test-top-rate-idle,small,98,rate_idle,400000,--constant-age --readout --require $(RATE_COVER_IDLE)))
$(eval $(call TOP_TEST,test-top-rate-reset,small,99,rate_reset,600000,--readout --require $(RATE_COVER_RESET)))
$(eval $(call TOP_TEST,test-top-rate-full,small,100,rate_full,400000,--constant-age --readout --require $(RATE_COVER_FULL)))
$(eval $(call TOP_TEST,test-top-rate-full-large,large,101,rate_full,400000,--constant-age --readout --require $(RATE_COVER_FULL)))
endef
TOP_LATE_RULES += RATE_TOP_RULES

# The large write sweep runs for about two minutes, so make test starts it early.
TEST_FIRST += test-top-rate-meet-large

TEST_TARGETS += test-top-rate test-top-rate-large test-top-rate-ring test-top-rate-meet test-top-rate-meet-large \
                test-top-rate-snap test-top-rate-bcr test-top-rate-idle test-top-rate-reset test-top-rate-full \
                test-top-rate-full-large
