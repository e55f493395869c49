// Checker of smp_spy: bus handshake, memory schedule, pattern hold, group select and DONE.
module smp_spy_chk #(
    parameter int NUM_BARREL = 8,
    parameter int NUM_ENDCAP = 16,
    parameter int NGROUPS = (NUM_BARREL + NUM_ENDCAP) / 8
) (
    input logic clk_sys,
    input logic rst_sys_n,
    input logic tim_run,
    input logic [3:0] tim_phase,
    input logic rbus_spy_req,
    input logic rbus_spy_win,
    input logic rbus_write,
    input logic spy_ack,
    input logic rbus_spy_refuse,
    input logic [31:0] rbus_spy_rdata,
    input logic spy_wrd_pend_q,
    input logic [1:0] spy_state_q,
    input logic spy_cap_on_q,
    input logic spy_rd_on_q,
    input logic spy_own,
    input logic spy_cand_ce,
    input logic spy_flags_ce,
    input logic [NGROUPS-1:0] spy_sel_q,
    input logic [NGROUPS-1:0] spy_play_q,
    input logic [NGROUPS-1:0] spy_next_q,
    input logic spy_played_q,
    input logic [511:0] spy_pat_q,
    input logic [7:0] spy_valid_q,
    input logic spy_done_q,
    input logic spy_rec_done,
    input logic spy_recording,
    input logic spy_play_done,
    input logic spy_play_last_q,
    input logic spy_loop_q,
    input logic spy_triggered_q
);

  localparam logic [1:0] IDLE = 2'd0;
  localparam logic [1:0] REC = 2'd1;
  localparam logic [1:0] PLAY = 2'd3;

  wire mem_slot = tim_run && (tim_phase >= 4'd1) && (tim_phase <= 4'd8);

  // BUS HANDSHAKE
  a_reg_ack_first :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      rbus_spy_req && (!rbus_spy_win || rbus_write) |-> spy_ack);

  a_win_read_two_waits :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      rbus_spy_req && rbus_spy_win && !rbus_write && !spy_wrd_pend_q |-> !spy_ack ##1
      (!rbus_spy_req || spy_ack));

  a_reg_read_never_refused :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      rbus_spy_req && !rbus_spy_win && !rbus_write |-> !rbus_spy_refuse);

  a_refused_read_zero :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      rbus_spy_req && spy_ack && rbus_spy_refuse && !rbus_write |-> rbus_spy_rdata == 32'd0);

  a_win_write_refused_in_mode :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      rbus_spy_req && rbus_spy_win && rbus_write && (spy_state_q != IDLE) |-> rbus_spy_refuse);

  a_win_read_refused_in_mode :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      rbus_spy_req && rbus_spy_win && !rbus_write && !spy_wrd_pend_q && (spy_state_q != IDLE)
      |=> !rbus_spy_req || rbus_spy_refuse);

  // MEMORY SCHEDULE
  // The memories serve the running mode only in cycles 1 to 8, and the
  // window only while no mode runs.
  a_own_in_mode :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      spy_own |-> mem_slot && (spy_state_q != IDLE));

  a_own_only_when_running :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      (spy_cand_ce || spy_flags_ce) && (spy_state_q != IDLE) |-> spy_own);

  a_flags_cycle1 :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      spy_flags_ce && spy_own |-> tim_phase == 4'd1);

  a_window_idle :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      (spy_cand_ce || spy_flags_ce) && !spy_own |-> spy_state_q == IDLE);

  a_capture_recording :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) spy_cap_on_q |-> spy_state_q == REC);

  a_read_playing :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) spy_rd_on_q |-> spy_state_q == PLAY);

  a_modes_apart :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) !(spy_cap_on_q && spy_rd_on_q));

  // PATTERN HOLD
  a_pattern_stable :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      tim_run && (tim_phase != 4'd10) && (|spy_play_q)
      |=> $stable(spy_pat_q) && $stable(spy_valid_q) && $stable(spy_play_q));

  a_play_changes_at_cycle10 :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      !(tim_run && (tim_phase == 4'd10)) |=> $stable(spy_play_q) && $stable(spy_played_q));

  a_next_changes_at_cycle9 :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      !(tim_run && (tim_phase == 4'd9)) |=> $stable(spy_next_q));

  a_played_in_mode :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      (|spy_play_q) |-> spy_state_q == PLAY);

  // GROUP SELECT
  a_sel_onehot :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) $onehot(spy_sel_q));

  a_play_onehot :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      $onehot0(spy_play_q) && $onehot0(spy_next_q));

  a_play_group :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      (|spy_play_q) |-> spy_play_q == spy_sel_q);

  a_played_bit :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) spy_played_q == (|spy_play_q));

  // DONE
  a_done_source :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      !spy_done_q && !(spy_recording && spy_rec_done) && !spy_play_done |=> !spy_done_q);

  a_rec_done_end :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      spy_recording && spy_rec_done |-> spy_cap_on_q && (tim_phase == 4'd8) && spy_triggered_q);

  a_play_done_end :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      spy_play_done |-> (tim_phase == 4'd10) && (|spy_play_q) && !spy_loop_q && spy_play_last_q);

endmodule
