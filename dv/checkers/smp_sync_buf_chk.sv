// Checker of smp_sync_buf: pointers, arm window, snapshot request and reads that meet a write.
// The properties sample the resets as data, and checker state starts from
// its declared value.
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off PROCASSINIT */
module smp_sync_buf_chk #(
    parameter int NUM_CAND = 2
) (
    input logic lnk_clk,
    input logic lrx_rst_n,
    input logic lrx_eof_pos,
    input logic lrx_eof_ok,
    input logic [2:0] cfg_wr_delay,
    input logic clk_sys,
    input logic rst_sys_n,
    input logic tim_last,
    input logic tim_align_start,
    input logic [2:0] cfg_rd_offset,
    input logic reg_snap_req,
    input logic sbf_pulse_det,
    input logic [3:0] sbf_arm_cnt_r,
    input logic sbf_window,
    input logic sbf_start,
    input logic sbf_run_r,
    input logic [2:0] sbf_wr_ptr_r,
    input logic [16*NUM_CAND+24:0] sbf_wr_bit_en,
    input logic [2:0] sbf_rd_ptr_r,
    input logic sbf_snap_req_r,
    input logic sbf_snap_pend
);

  // WRITE POINTER
  // It moves only at the start and at the locked end-of-frame positions of
  // a running write side, one slot per frame period.
  int words_since_eof = 0;

  always @(posedge lnk_clk or negedge lrx_rst_n) begin
    if (!lrx_rst_n) words_since_eof <= 0;
    else if (lrx_eof_pos) words_since_eof <= 1;
    else if (words_since_eof > 0) words_since_eof <= words_since_eof + 1;
  end

  a_wr_ptr_step :
  assert property (@(posedge lnk_clk) disable iff (!lrx_rst_n)
      sbf_run_r && lrx_eof_pos && !sbf_start |=> sbf_wr_ptr_r == 3'($past(
      sbf_wr_ptr_r
  ) + 1));

  a_wr_ptr_hold :
  assert property (@(posedge lnk_clk) disable iff (!lrx_rst_n)
      !sbf_start && !(sbf_run_r && lrx_eof_pos) |=> $stable(
      sbf_wr_ptr_r
  ));

  a_wr_ptr_start :
  assert property (@(posedge lnk_clk) disable iff (!lrx_rst_n) sbf_start |=> sbf_wr_ptr_r == 3'd0);

  a_frame_period :
  assert property (@(posedge lnk_clk) disable iff (!lrx_rst_n)
      sbf_run_r && lrx_eof_pos && words_since_eof > 0 |-> words_since_eof == 8);

  a_write_running :
  assert property (@(posedge lnk_clk) disable iff (!lrx_rst_n) |sbf_wr_bit_en |-> sbf_run_r);

  // ARM WINDOW
  // Eight consecutive words, unless the write side starts or a new pulse
  // arrives first.
  int window_len = 0;

  always @(posedge lnk_clk or negedge lrx_rst_n) begin
    if (!lrx_rst_n) window_len <= 0;
    else if (sbf_pulse_det) window_len <= 0;
    else if (sbf_window) window_len <= window_len + 1;
    else window_len <= 0;
  end

  a_window_max :
  assert property (@(posedge lnk_clk) disable iff (!lrx_rst_n) sbf_window |-> window_len < 8);

  a_window_len :
  assert property (@(posedge lnk_clk) disable iff (!lrx_rst_n)
      sbf_window && !sbf_start && !sbf_pulse_det ##1 !sbf_window && !sbf_pulse_det |->
      window_len == 8);

  a_window_delay :
  assert property (@(posedge lnk_clk) disable iff (!lrx_rst_n)
      sbf_pulse_det |=> sbf_arm_cnt_r == 4'(8 + $past(
      cfg_wr_delay
  )));

  a_start_eof :
  assert property (@(posedge lnk_clk) disable iff (!lrx_rst_n) sbf_start |-> lrx_eof_ok);

  // READ POINTER
  a_rd_ptr_step :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) tim_last |=> sbf_rd_ptr_r == ($past(
      tim_align_start
  ) ? $past(
      cfg_rd_offset
  ) : 3'($past(
      sbf_rd_ptr_r
  ) + 1)));

  a_rd_ptr_hold :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) !tim_last |=> $stable(sbf_rd_ptr_r));

  // SNAPSHOT REQUEST
  a_snap_no_request_pending :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      reg_snap_req && sbf_snap_pend |=> $stable(
      sbf_snap_req_r
  ));

  a_snap_toggle :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) $changed(
      sbf_snap_req_r
  ) |-> $past(
      reg_snap_req && !sbf_snap_pend
  ));

  // READS THAT MEET A WRITE
  // The system cycle is counted from tim_last. For an alignment whose
  // offset lies in the usable window (bin arithmetic of the minimum-latency
  // rule, the arming word at window position 2 to 4), no write may reach
  // the slot being read in cycles 0 to 4.
  int sys_cycle = 99;
  int chk_delay = 0;
  int chk_offset = 0;
  int chk_arm_pos = 0;
  int issue_seq = 0;  // pulses issued
  int start_seq = -1;  // pulse that the last start belongs to

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      sys_cycle <= 99;
    end else begin
      sys_cycle <= tim_last ? 0 : sys_cycle + 1;
      if (tim_last && tim_align_start) begin
        chk_offset <= int'(cfg_rd_offset);
        issue_seq  <= issue_seq + 1;
      end
    end
  end

  always @(posedge lnk_clk) begin
    if (lrx_rst_n && sbf_pulse_det) chk_delay <= int'(cfg_wr_delay);
    if (lrx_rst_n && sbf_start) begin
      chk_arm_pos <= 8 - int'(sbf_arm_cnt_r);
      start_seq   <= issue_seq;
    end
  end

  function automatic bit usable(int delay, int offset, int arm_pos);
    int n_min = (16 + delay + 7) / 8;
    int n_max = (11 * (76 + delay - NUM_CAND) - 40) / 88;
    int n = (8 - offset) % 8;
    if (n < n_min) n += 8;
    return arm_pos >= 2 && arm_pos <= 4 && n <= n_max;
  endfunction

  wire chk_in_read = sys_cycle <= 4;
  wire chk_enable = (start_seq == issue_seq) && usable(chk_delay, chk_offset, chk_arm_pos);

  a_read_meets_write :
  assert property (@(posedge lnk_clk) disable iff (!lrx_rst_n || !rst_sys_n)
      !(|sbf_wr_bit_en && sbf_wr_ptr_r == sbf_rd_ptr_r && chk_in_read && chk_enable));

endmodule
