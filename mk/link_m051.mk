# EQUIVALENCE OF MUTANT M051
# Both receiver types with the reset value of lrx_prbs_r mutated have the
# same outputs as the design after a reset, by eqy on the wrapper and script
# of formal-link-rx-eqv (formal/link_rx_eqv), which hold no mutant of their own.
$(eval $(call EQY_MUTANT,formal-link-rx-m051,M051,link_rx_eqv,link_rx,smp_link_rx.v))
