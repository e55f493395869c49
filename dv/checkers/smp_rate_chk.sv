// Checker of smp_rate: bus handshake, flush schedule, bank roles, intervals and the counts of each snapshot.
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module smp_rate_chk #(
    parameter int NUM_BARREL = 8,
    parameter int NUM_ENDCAP = 16,
    parameter int KPS = 12,
    parameter int REC_W = 23,
    parameter int WORDS = 50,
    parameter int WORD_W = 6,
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
    input logic [CNT_W-1:0] rate_xings_hold_q,
    input logic [11:0] tim_bc,
    input logic [11:0] cfg_bc_load,
    input logic [KPS*REC_W-1:0] dec_slice_rec_q,
    input logic [KPS-1:0] dec_slice_rem_q,
    input logic [44:0] mlt_count_q,
    input logic [1:0] xch_used,
    input logic [9:0] rbus_addr,
    input logic [31:0] rbus_wdata,
    input logic [31:0] rbus_wmask,
    input logic rbus_rate_refuse,
    input logic [31:0] rbus_rate_rdata,
    input logic [1:0] rate_irq,
    input logic rate_en_q,
    input logic rate_hold_q,
    input logic [15:0] rate_orbits_cfg_q,
    input logic [6:0] rate_link_cfg_q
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

  // INTERVALS AND SNAPSHOTS
  // The formal harness of the unit includes the same model and states each
  // property below as one expression.
  `include "smp_defs.vh"
  `include "smp_build.vh"
  `include "smp_regmap.vh"
  `include "smp_rate.vh"

  localparam int XINGS_INDEX = SMP_RATE_IX_XINGS;
  localparam longint CNT_MAX = (64'd1 << CNT_W) - 1;

  `include "dv/checkers/smp_rate_model.svh"

  // SHADOW COUNTS
  // Every counter of both sets, unsaturated, and the snapshot as published.
  longint shadow[2][NCNT];
  longint snap[NCNT];
  longint read_expect_q;
  int read_index;

  assign read_index = int'(rbus_addr) - int'(A_CNT);

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      for (int i = 0; i < NCNT; i++) begin
        shadow[0][i] <= 0;
        shadow[1][i] <= 0;
        snap[i] <= 0;
      end
      read_expect_q <= 0;
    end else begin
      for (int i = 0; i < NCNT; i++) begin
        if (m_start || m_end) shadow[m_set_next][i] <= (i == XINGS_INDEX) ? 1 : 0;
        else if (xing0 && m_active_next && i == XINGS_INDEX)
          shadow[m_set_next][i] <= shadow[m_set_next][i] + 1;
        else if (!xing0 && m_counted_q && i != XINGS_INDEX)
          shadow[m_count_set_q][i] <= shadow[m_count_set_q][i] + longint'(u_ref.acc_inc[INC_W*i+:INC_W]);
        if (m_publish) snap[i] <= (shadow[!m_set_q][i] > CNT_MAX) ? CNT_MAX : shadow[!m_set_q][i];
      end
      if (issue) read_expect_q <= (m_snap_valid_q && read_index < NCNT) ? snap[read_index] : 0;
    end
  end

  // INTERVAL PROPERTIES
  a_model_start :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) rate_start == m_start);

  a_model_end :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) rate_end == m_end);

  a_model_skip :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) rate_skip == m_skip);

  a_model_publish :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) rate_publish == m_publish);

  a_model_ack :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      rate_ack == (rbus_rate_req && (!sel_cnt || rbus_write || m_wait_q)));

  // No increment is lost or counted twice: a counter read returns the
  // saturated sum of the increments of its interval.
  a_counter_read :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      cnt_done |-> rbus_rate_rdata == 32'(read_expect_q));

  a_xings_read :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      reg_read && rbus_addr == A_XINGS |-> rbus_rate_rdata == 32'(snap[XINGS_INDEX]));

  a_status_read :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      reg_read && rbus_addr == A_STATUS |->
      rbus_rate_rdata == {13'd0, m_pend_q, m_drain_q, m_active_q, m_seq_q});

  a_irq :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      rate_irq == {m_skipped_q, m_ready_q});

endmodule
