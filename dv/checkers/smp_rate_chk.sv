// Checker of smp_rate: bus handshake, flush schedule, bank roles and the crossing count of each interval.
/* verilator lint_off SYNCASYNCNET */
module smp_rate_chk #(
    parameter int WORDS = 50,
    parameter int WORD_W = 6,
    parameter int DRAIN_W = 6,
    parameter int CNT_W = 32
) (
    input logic clk_sys,
    input logic rst_sys_n,
    input logic tim_run,
    input logic [3:0] tim_phase,
    input logic rbus_rate_req,
    input logic rbus_write,
    input logic rate_ack,
    input logic rate_sel_cnt,
    input logic rate_sw_issue,
    input logic rate_rd_wait_q,
    input logic [WORD_W-1:0] rate_cnt_word,
    input logic rate_flush,
    input logic rate_flush_set,
    input logic rate_flush_write,
    input logic [WORD_W-1:0] rate_ptr_q,
    input logic rate_snap_bank,
    input logic rate_start,
    input logic rate_end,
    input logic rate_skip,
    input logic rate_publish,
    input logic rate_active_q,
    input logic rate_drain_q,
    input logic rate_set_q,
    input logic rate_wr_v_q,
    input logic rate_wr_set_q,
    input logic [WORD_W-1:0] rate_wr_word_q,
    input logic [CNT_W-1:0] rate_xings_hold_q
);

  // BUS HANDSHAKE
  a_ack_in_req :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) rate_ack |-> rbus_rate_req);

  a_reg_ack_first :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      rbus_rate_req && (!rate_sel_cnt || rbus_write) |-> rate_ack);

  a_cnt_no_first_ack :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) rate_sw_issue |-> !rate_ack);

  a_cnt_ack_second :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      rate_sw_issue |=> rbus_rate_req && rate_ack);

  a_cnt_ack_only_second :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      rbus_rate_req && rate_sel_cnt && !rbus_write && rate_ack |-> rate_rd_wait_q);

  // FLUSH SCHEDULE
  // The pointer steps through every word in order, and a drain pass flushes
  // each word exactly once between the ending boundary and the publish.
  logic [WORD_W-1:0] next_word;
  assign next_word = (rate_ptr_q == WORD_W'(WORDS - 1)) ? '0 : rate_ptr_q + 1'b1;

  a_ptr_order :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      rate_flush |=> rate_ptr_q == $past(next_word));

  a_ptr_still :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) !rate_flush |=> $stable(rate_ptr_q));

  a_ptr_range :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) int'(rate_ptr_q) < WORDS);

  int drain_flushes;
  logic [WORDS-1:0] drained;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      drain_flushes <= 0;
      drained <= '0;
    end else if (rate_end) begin
      drain_flushes <= 1;
      drained <= WORDS'(1) << rate_ptr_q;
    end else if (rate_drain_q && rate_flush) begin
      drain_flushes <= drain_flushes + 1;
      drained <= drained | (WORDS'(1) << rate_ptr_q);
    end
  end

  a_drain_every_word :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      rate_publish |-> drain_flushes == WORDS && (&drained));

  a_drain_set :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      rate_drain_q && rate_flush |-> rate_flush_set == !rate_set_q);

  // BANK ROLES
  // The snapshot bank is never flushed, changes only at the end of a drain,
  // and no bank reads the word it writes in the same cycle.
  a_snap_not_flushed :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      rate_flush |-> rate_flush_set != rate_snap_bank);

  a_snap_swap_at_publish :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      $changed(rate_snap_bank) |-> $past(rate_publish));

  a_set_swap_at_end :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      $changed(rate_set_q) |-> $past(rate_end));

  a_no_write_snap :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      rate_wr_v_q |-> rate_wr_set_q != rate_snap_bank || $past(rate_publish, 1) || $past(rate_publish, 2));

  a_no_read_during_write_flush :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      rate_wr_v_q && rate_flush && !rate_flush_write && rate_flush_set == rate_wr_set_q
      |-> rate_ptr_q != rate_wr_word_q);

  a_no_read_during_write_sw :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      rate_wr_v_q && rate_sw_issue && rate_snap_bank == rate_wr_set_q
      |-> rate_cnt_word != rate_wr_word_q);

  a_skip_in_drain :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) rate_skip |-> rate_drain_q);

  a_end_not_in_drain :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) rate_end |-> !rate_drain_q);

  // CROSSING COUNT
  // Every crossing counted in cycle 1 belongs to the interval that runs
  // then, and the XINGS counter of an ended interval, as published, holds
  // exactly that count.
  longint xings_running;
  longint xings_ended;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      xings_running <= 0;
      xings_ended <= 0;
    end else begin
      if (rate_start || rate_end) xings_running <= 0;
      else if (tim_run && tim_phase == 4'd1 && rate_active_q) xings_running <= xings_running + 1;
      if (rate_end) xings_ended <= xings_running;
    end
  end

  a_xings_conserved :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      rate_publish |-> rate_xings_hold_q == CNT_W'((xings_ended > (64'd1 << CNT_W) - 1) ?
      (64'd1 << CNT_W) - 1 : xings_ended));

endmodule
