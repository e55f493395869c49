# LEVEL-1 TOP-LEVEL TESTS
# Each run also checks the readout log against the level-1 model. The rules are queued
# because mk/top.mk, which defines TOP_OUT and the binaries, is read after this fragment.
L1_COVER := record_compared,event_checked,busy_from_threshold,busy_low
L1_COVER_ISO := $(L1_COVER),record_not_iso
L1_COVER_FULL := derandomizer_full,l1a_refused,lost_flag,l1a_refused_inside_previous_window,l1a_refused_as_last_beat_leaves,busy_from_threshold
L1_COVER_RESET := event_cut_by_reset,unwritten_flag,unwritten_record,l1a_ignored_stopped,busy_before_filled,event_checked,l1a_refused_before_reset,l1a_refused_last_cycle_before_reset,first_event_after_reset,record_compared,lost_flag
L1_COVER_OVF := record_compared,event_checked,l1a_refused,lost_flag,ovf_saturated,read_300c_max,lost_after_saturation,ovf_cleared_at_max,read_3008,read_3010,read_0038
L1_COVER_REGS := l1_cfg_refused,l1_cfg_written,read_3000,read_3004,read_3008,read_300c,read_3010,read_0038,lost_flag

# Error protection.
L1_COVER_ECC := ecc_injected_corrected,ecc_injected_uncorrectable,ecc_parity_flipped,header_corrected,header_uncorrectable,ecc_record_compared,read_par_cnt_nonzero,read_irq_l1_ecc,l1_inj_written,l1_inj_refused,l1_inj_refused_pending,read_3014,read_3018,read_301c,read_3020,read_3024
L1_COVER_ECC_INJ := $(L1_COVER_ECC),ecc_flip_taken_mid_copy,ecc_every_single_bit_word0_col0,ecc_every_single_bit_word1_col0
L1_COVER_ECC_INJ_LARGE := $(L1_COVER_ECC_INJ),ecc_every_single_bit_word0_col1
L1_COVER_ECC_UPSET := ecc_three_flips,ecc_upset_corrected,ecc_upset_uncorrectable,ecc_upset_read_again,ecc_upset_not_read,ecc_cnt_clear_meets_count,ecc_w1c_meets_count,l1a_refused,derandomizer_full,header_corrected,header_uncorrectable,ecc_record_compared,read_irq_l1_ecc
L1_COVER_ECC_RESET := ecc_pending_dropped_by_reset,ecc_inj_armed,ecc_par_armed,ecc_injected_corrected,ecc_injected_uncorrectable,first_event_after_reset,l1a_ignored_stopped,read_3020,read_301c
L1_COVER_ECC_SAT := ecc_corrected_saturated,read_ecc_corrected_max,ecc_cnt_cleared_at_max,ecc_upset_read_again
L1_COVER_ECC_SAT_BOTH := $(L1_COVER_ECC_SAT),ecc_uncorrectable_saturated,read_ecc_uncorrectable_max

# Counter clears and W1C writes meeting an event of their counter in each cycle of the
# write, and irq checked in every cycle.
L1_MEET_NONE :=
L1_MEET_COMMA := ,
L1_MEET_POINTS := $(foreach k,corrected uncorrectable parity ovf,$(foreach w,clear w1c,$(foreach p,setup first_access completing,meet_$(k)_$(w)_$(p))))
L1_COVER_MEET := $(subst $(L1_MEET_NONE) ,$(L1_MEET_COMMA),$(L1_MEET_POINTS)),$\
                 meet_ecc_clear_both,meet_ecc_w1c_both,meet_ovf_clear_both,meet_ovf_w1c_both,$\
                 irq_checked,irq_rise_checked,irq_fall_checked,w1c_completing_flag_cleared,l1a_refused,read_300c,$\
                 read_3010,read_3014,read_3018,read_0038

# Every run also checks the offer rule of the readout in the testbench (+ro_rate) and prints
# its beat rate. The rate test fails unless events of every window were measured.
define L1_TOP_RULES
$(eval $(call TOP_TEST,test-top-l1-rate,small,42,l1_rate,300000,--constant-age --readout --require $(L1_COVER),+ro_rate +ro_rate_require))
$(eval $(call TOP_TEST,test-top-l1,small,31,l1,1200000,--constant-age --readout --require $(L1_COVER_ISO),+ro_rate))
$(eval $(call TOP_TEST,test-top-l1-full,small,32,l1_full,1200000,--constant-age --readout --require $(L1_COVER_FULL),+ro_rate))
$(eval $(call TOP_TEST,test-top-l1-reset,small,33,l1_reset,1200000,--readout --require $(L1_COVER_RESET),+ro_rate))
$(eval $(call TOP_TEST,test-top-l1-regs,small,34,l1_regs,400000,--readout --require $(L1_COVER_REGS),+ro_rate))
$(eval $(call TOP_TEST,test-top-l1-ovf,small,36,l1_ovf,900000,--constant-age --readout --require $(L1_COVER_OVF),+ro_rate))
$(eval $(call TOP_TEST,test-top-l1-large,large,35,l1_large,600000,--constant-age --readout --require $(L1_COVER_ISO),+ro_rate))
$(eval $(call TOP_TEST,test-top-l1-ecc-inj,small,61,l1_ecc_inj,250000,--constant-age --readout --require $(L1_COVER_ECC_INJ),+ro_rate))
$(eval $(call TOP_TEST,test-top-l1-ecc-inj-large,large,62,l1_ecc_inj,300000,--constant-age --readout --require $(L1_COVER_ECC_INJ_LARGE),+ro_rate))
$(eval $(call TOP_TEST,test-top-l1-ecc-upset,small,63,l1_ecc_upset,200000,--constant-age --readout --require $(L1_COVER_ECC_UPSET),+ro_rate))
$(eval $(call TOP_TEST,test-top-l1-ecc-reset,small,64,l1_ecc_reset,300000,--readout --require $(L1_COVER_ECC_RESET),+ro_rate))
$(eval $(call TOP_TEST,test-top-l1-ecc-sat,small,65,l1_ecc_sat,900000,--constant-age --readout --require $(L1_COVER_ECC_SAT),+ro_rate))
$(eval $(call TOP_TEST,l1-ecc-sat-both,small,66,l1_ecc_sat_both,1800000,--constant-age --readout --require $(L1_COVER_ECC_SAT_BOTH),+ro_rate))
$(eval $(call TOP_TEST,test-top-l1-meet,small,67,l1_ecc_upset,150000,--constant-age --readout --require $(L1_COVER_MEET),+ro_rate +l1_meet))
$(eval $(call TOP_TEST,test-top-l1-meet-large,large,68,l1_ecc_upset,150000,--constant-age --readout --require $(L1_COVER_MEET),+ro_rate +l1_meet))
endef
TOP_LATE_RULES += L1_TOP_RULES

TEST_TARGETS += test-top-l1-rate test-top-l1 test-top-l1-full test-top-l1-reset test-top-l1-regs test-top-l1-ovf test-top-l1-large
TEST_TARGETS += test-top-l1-ecc-inj test-top-l1-ecc-inj-large test-top-l1-ecc-upset test-top-l1-ecc-reset test-top-l1-ecc-sat
TEST_TARGETS += test-top-l1-meet test-top-l1-meet-large
# Saturation of both error counters takes twice the CI run's crossings and runs alone.
.PHONY: l1-ecc-sat-both
# The saturation run is the longest of the small testbench.
TEST_FIRST += test-top-l1-ovf
