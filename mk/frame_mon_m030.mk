# EQUIVALENCE OF MUTANT M030
# Both monitor types (NUM_CAND 2 and 4) with the reset value of
# fmn_latch_bcid_r mutated have the same outputs as the design after a reset,
# by eqy on formal/frame_mon_eqv, which holds no mutant of its own.
$(eval $(call EQY_MUTANT,formal-frame-mon-m030,M030,frame_mon_eqv,frame_mon,smp_frame_mon.v))
