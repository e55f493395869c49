// Checker of smp_link_rx: frame lock, PRBS lock, field positions, event counters and the snapshot handshake.
// The properties sample the resets as data, and checker state starts from
// its declared value.
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off PROCASSINIT */
module smp_link_rx_chk #(
    parameter int NUM_CAND = 2
) (
    input logic lnk_clk,
    input logic rst_n,
    input logic xing_rst_n,
    input logic [3:0] cfg_lock_loss,
    input logic lrx_at_eof,
    input logic lrx_is_eof,
    input logic lrx_eof_bad,
    input logic lrx_locked_r,
    input logic [3:0] lrx_count_r,
    input logic [NUM_CAND:0] lrx_field_en,
    input logic lrx_eof_pos,
    input logic lrx_code_err_r,
    input logic lrx_frame_event,
    input logic lrx_clear,
    input logic [7:0] lrx_code_cnt_r,
    input logic [7:0] lrx_frame_cnt_r,
    input logic lrx_snap,
    input logic lrx_snap_req_s,
    input logic lrx_snap_ack_r,
    input logic [15:0] lrx_hold_r,
    // The PRBS signals default to frame mode for benches that bind the
    // checker by name list and never enter PRBS mode.
    input logic lrx_prbs_r = 1'b0,
    input logic lrx_mode_change = 1'b0,
    input logic lrx_prbs_err = 1'b0,
    input logic lrx_prbs_event = 1'b0
);

  function automatic logic [7:0] sat_inc(logic [7:0] v, logic inc);
    return (inc && v != 8'hFF) ? v + 8'd1 : v;
  endfunction

  function automatic logic [15:0] sat_inc16(logic [15:0] v, logic inc);
    return (inc && v != 16'hFFFF) ? v + 16'd1 : v;
  endfunction

  // Frame rules hold in cycles that neither check PRBS words nor change mode.
  wire frames = !lrx_prbs_r && !lrx_mode_change;

  // LOCK
  a_lock_gain :
  assert property (@(posedge lnk_clk) disable iff (!rst_n) $rose(
      lrx_locked_r
  ) && $past(
      frames
  ) |-> $past(
      lrx_at_eof && lrx_is_eof && lrx_count_r == 4'd3
  ));

  a_lock_loss :
  assert property (@(posedge lnk_clk) disable iff (!rst_n) $fell(
      lrx_locked_r
  ) && $past(
      frames
  ) |-> $past(
      lrx_at_eof && lrx_eof_bad && (5'(lrx_count_r) + 5'd1 >= 5'(cfg_lock_loss))
  ));

  // A LOCK_LOSS write keeps the count, which can then exceed the new value
  // until the next bad period. The bound is the value that judged the last one.
  a_loss_count :
  assert property (@(posedge lnk_clk) disable iff (!rst_n) lrx_locked_r && $past(
      frames && lrx_at_eof && lrx_locked_r
  ) && $past(
      cfg_lock_loss
  ) != 4'd0 |-> lrx_count_r < $past(
      cfg_lock_loss
  ));

  a_acquire_count :
  assert property (@(posedge lnk_clk) disable iff (!rst_n)
      !lrx_locked_r && !lrx_prbs_r |-> lrx_count_r <= 4'd3);

  // PRBS LOCK
  a_prbs_lock_gain :
  assert property (@(posedge lnk_clk) disable iff (!rst_n) $rose(
      lrx_locked_r
  ) |-> $past(
      frames
  ) || $past(
      !lrx_prbs_err && lrx_count_r == 4'd7
  ));

  a_prbs_lock_loss :
  assert property (@(posedge lnk_clk) disable iff (!rst_n) $fell(
      lrx_locked_r
  ) && $past(
      lrx_prbs_r && !lrx_mode_change
  ) |-> $past(
      lrx_prbs_err && (5'(lrx_count_r) + 5'd1 >= 5'(cfg_lock_loss))
  ));

  a_prbs_acquire_count :
  assert property (@(posedge lnk_clk) disable iff (!rst_n)
      !lrx_locked_r && lrx_prbs_r |-> lrx_count_r <= 4'd7);

  a_mode_change :
  assert property (@(posedge lnk_clk) disable iff (!rst_n) lrx_mode_change |=> !lrx_locked_r &&
      lrx_count_r == 4'd0 && lrx_code_cnt_r == 8'd0 && lrx_frame_cnt_r == 8'd0);

  a_prbs_no_fields :
  assert property (@(posedge lnk_clk) disable iff (!rst_n)
      lrx_prbs_r |-> !(|lrx_field_en) && !lrx_eof_pos);

  // The frame lock and the PRBS lock are gates of the lock flag and the
  // mode, and both go to the status synchronizer, so the two registers never
  // change at one edge. The mode changes of a locked receiver are counted.
  a_mode_lock_apart :
  assert property (@(posedge lnk_clk) disable iff (!rst_n)
      !($changed(lrx_locked_r) && $changed(lrx_prbs_r)));

  int locked_mode_changes = 0;

  always @(posedge lnk_clk) begin
    if (rst_n && lrx_mode_change && lrx_locked_r) locked_mode_changes <= locked_mode_changes + 1;
  end

  final
    if (locked_mode_changes != 0)
      $display("cover: mode_change_while_locked %0d", locked_mode_changes);

  // FIELD POSITIONS
  a_fields_onehot :
  assert property (@(posedge lnk_clk) disable iff (!rst_n) $onehot0({lrx_field_en, lrx_eof_pos}));

  a_fields_locked :
  assert property (@(posedge lnk_clk) disable iff (!rst_n)
      (|lrx_field_en || lrx_eof_pos) |-> lrx_locked_r);

  a_fields_order :
  assert property (@(posedge lnk_clk) disable iff (!rst_n)
      lrx_field_en[0] |=> lrx_field_en[1] || !lrx_locked_r);

  a_flags_before_eof :
  assert property (@(posedge lnk_clk) disable iff (!rst_n)
      lrx_field_en[NUM_CAND] |=> lrx_eof_pos || !lrx_locked_r);

  // EVENT COUNTERS
  a_frame_event :
  assert property (@(posedge lnk_clk) disable iff (!rst_n) lrx_frame_event |-> lrx_eof_pos);

  a_code_count :
  assert property (@(posedge lnk_clk) disable iff (!rst_n)
      !lrx_clear && frames |=> lrx_code_cnt_r == sat_inc(
      $past(lrx_code_cnt_r), $past(lrx_code_err_r)
  ));

  a_frame_count :
  assert property (@(posedge lnk_clk) disable iff (!rst_n)
      !lrx_clear && frames |=> lrx_frame_cnt_r == sat_inc(
      $past(lrx_frame_cnt_r), $past(lrx_frame_event)
  ));

  a_prbs_count :
  assert property (@(posedge lnk_clk) disable iff (!rst_n)
      !lrx_clear && !lrx_mode_change && lrx_prbs_r |=> {lrx_frame_cnt_r, lrx_code_cnt_r} == sat_inc16(
      {$past(lrx_frame_cnt_r), $past(lrx_code_cnt_r)}, $past(lrx_prbs_event)
  ));

  a_clear :
  assert property (@(posedge lnk_clk) disable iff (!rst_n)
      lrx_clear |=> lrx_code_cnt_r == 8'd0 && lrx_frame_cnt_r == 8'd0);

  // SNAPSHOT HANDSHAKE
  a_ack_follows_request :
  assert property (@(posedge lnk_clk) disable iff (!xing_rst_n) $changed(
      lrx_snap_ack_r
  ) |-> $past(
      lrx_snap
  ) && lrx_snap_ack_r == $past(
      lrx_snap_req_s
  ));

  // Flops behind the reset synchronizer take their reset at the first link
  // edge in simulation when the synchronizer starts at zero, so this check
  // begins after that edge.
  bit first_edge_seen = 1'b0;

  always @(posedge lnk_clk) first_edge_seen <= 1'b1;

  a_no_snapshot_in_reset :
  assert property (@(posedge lnk_clk) disable iff (!first_edge_seen) !rst_n |-> !lrx_snap);

  a_hold_on_snapshot :
  assert property (@(posedge lnk_clk) disable iff (!rst_n || !xing_rst_n)
      lrx_snap |=> lrx_hold_r == {$past(
      lrx_frame_cnt_r
  ), $past(
      lrx_code_cnt_r
  )});

  a_hold_stable :
  assert property (@(posedge lnk_clk) disable iff (!rst_n || !xing_rst_n) !lrx_snap |=> $stable(
      lrx_hold_r
  ));

endmodule
