# SNAPSHOT AND PLAYBACK AT THE TOP LEVEL
# The tests share the testbench binaries of mk/top.mk, which is read after this fragment, so
# the rules are queued in TOP_LATE_RULES and, for the ring, TOP_RING_LATE_RULES. The model
# checks every TX frame, exchange word, register read and window read of a run.
SPY_NONE :=
SPY_COMMA := ,
SPY_LIST = $(subst $(SPY_NONE) ,$(SPY_COMMA),$(strip $(1)))
SPY_GROUPS = $(foreach g,$(1),spy_snapshot_group_$(g))

SPY_COVER_SNAP_POINTS := spy_done_cmd spy_done_bcid spy_done_err spy_post_0 spy_post_31 spy_wrapped \
                         spy_trigger_from_status spy_window_read_exact spy_window_read_refused \
                         spy_window_write_recording_refused spy_cmd_stop_recording spy_cmd_trig_idle \
                         spy_cfg_refused spy_len_refused spy_cmd_refused spy_err_bad_frame spy_rearm \
                         spy_window_read_recording_refused spy_cmd_trig_recording_cycle_0 \
                         spy_cmd_trig_recording_cycle_9 spy_cmd_trig_recording_cycle_10
SPY_COVER_SNAP := $(call SPY_LIST,$(SPY_COVER_SNAP_POINTS) $(call SPY_GROUPS,0 1 2))
SPY_COVER_SNAP_LARGE := $(call SPY_LIST,$(SPY_COVER_SNAP_POINTS) $(call SPY_GROUPS,0 1 2 3 4 5 6 7 8 9 10 11 12))
SPY_COVER_PLAY := $(call SPY_LIST,spy_played_link_valid spy_played_link_invalid spy_tx1_playback \
                  spy_outside_group_used spy_played_overlap spy_played_equal_pt_across_group spy_played_iso \
                  spy_play_once spy_play_loop spy_start_orbit spy_start_bcid spy_window_read_exact \
                  spy_window_read_refused spy_window_write_waiting_refused spy_window_write_playing_refused \
                  spy_cmd_stop_playing spy_played_sent spy_playback_from_neighbour spy_window_read_waiting_refused \
                  spy_window_read_playing_refused spy_cmd_stop_playing_cycle_0 spy_cmd_stop_playing_cycle_9 \
                  spy_cmd_stop_playing_cycle_10 header_playback record_compared event_checked)
SPY_COVER_LINKS := $(call SPY_LIST,spy_played_link_valid spy_played_link_calibrating spy_played_link_dontcare \
                   spy_played_link_prbs spy_tx1_playback spy_cmd_stop_playing calibrated_link_used header_playback \
                   record_compared event_checked)
SPY_COVER_RING := $(call SPY_LIST,spy_played_sent spy_playback_from_neighbour spy_neighbour_played_veto \
                  spy_neighbour_played_mark spy_neighbour_played_veto_or_mark \
                  spy_tx1_playback spy_cmd_stop_playing header_playback record_compared event_checked)
SPY_COVER_RESET := $(call SPY_LIST,spy_first_cycle_cfg spy_first_cycle_bcid spy_first_cycle_len \
                   spy_first_cycle_status spy_first_cycle_sticky spy_first_cycle_cmd spy_first_cycle_window \
                   spy_first_cycle_window_write spy_reset_recording spy_reset_waiting spy_reset_playing)

define SPY_TOP_RULES
$(eval $(call TOP_TEST,test-top-spy-snap,small,91,spy_snap,400000,--constant-age --require $(SPY_COVER_SNAP)))
$(eval $(call TOP_TEST,test-top-spy-snap-large,large,92,spy_snap,400000,--constant-age --require $(SPY_COVER_SNAP_LARGE)))
$(eval $(call TOP_TEST,test-top-spy-play,small,93,spy_play,300000,--constant-age --readout --require $(SPY_COVER_PLAY)))
$(eval $(call TOP_TEST,test-top-spy-play-large,large,94,spy_play,300000,--constant-age --readout --require $(SPY_COVER_PLAY)))
$(eval $(call TOP_TEST,test-top-spy-play-links,small,95,spy_play_links,600000,--readout --require $(SPY_COVER_LINKS)))
$(eval $(call TOP_TEST,test-top-spy-play-links-large,large,96,spy_play_links,600000,--readout --require $(SPY_COVER_LINKS)))
$(eval $(call TOP_TEST,test-top-spy-reset,small,97,spy_reset,200000,--require $(SPY_COVER_RESET)))
$(eval $(call TOP_TEST,test-top-spy-reset-large,large,98,spy_reset,200000,--require $(SPY_COVER_RESET)))
endef
TOP_LATE_RULES += SPY_TOP_RULES

define SPY_RING_RULES
$(eval $(call TOP_RING_TEST,test-top-spy-ring,99,spy_ring,120000,--constant-age --readout --require $(SPY_COVER_RING)))
endef
TOP_RING_LATE_RULES += SPY_RING_RULES

TEST_TARGETS += test-top-spy-snap test-top-spy-snap-large test-top-spy-play test-top-spy-play-large \
                test-top-spy-play-links test-top-spy-play-links-large test-top-spy-reset test-top-spy-reset-large \
                test-top-spy-ring
TEST_FIRST += test-top-spy-snap-large test-top-spy-play-links-large test-top-spy-reset-large test-top-spy-play-large
