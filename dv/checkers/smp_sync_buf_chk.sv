// Checker of smp_sync_buf: pointers, arm window, status RUN bit, snapshot request and reads that meet a write.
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
    input logic lrx_prbs_lock,
    input logic [2:0] sbf_wr_ptr_r,
    input logic [16*NUM_CAND+24:0] sbf_wr_bit_en,
    input logic [2:0] sbf_rd_ptr_r,
    input logic sbf_snap_req_r,
    input logic sbf_snap_pend,
    input int slot_read_last = 4  // last cycle of the slot read, SLICE_START + 3 of the build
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

  // STATUS RUN BIT
  // The RUN input of the status synchronizer is the OR of the run flag and
  // the PRBS lock of the link, logic on the source side of the crossing. The
  // OR changes at most once per link edge, and so cannot glitch, only while
  // the two never change at the same edge. They are never high together
  // either, so the asynchronous link reset clears at most one of them.
  a_status_run_one_change :
  assert property (@(posedge lnk_clk) disable iff (!lrx_rst_n)
      !($changed(sbf_run_r) && $changed(lrx_prbs_lock)));

  a_status_run_exclusive :
  assert property (@(posedge lnk_clk) disable iff (!lrx_rst_n) !(sbf_run_r && lrx_prbs_lock));

  // Each change alone, counted with the values the properties sample, so
  // that a test can show that both were reached. Printed as cover lines by
  // the checkers of links whose PRBS lock changed.
  logic run_d = 1'b0;
  logic prbs_lock_d = 1'b0;
  int run_alone = 0;
  int prbs_lock_alone = 0;

  always @(posedge lnk_clk) begin
    run_d <= sbf_run_r;
    prbs_lock_d <= lrx_prbs_lock;
    if (lrx_rst_n && sbf_run_r != run_d && lrx_prbs_lock == prbs_lock_d)
      run_alone <= run_alone + 1;
    if (lrx_rst_n && lrx_prbs_lock != prbs_lock_d && sbf_run_r == run_d)
      prbs_lock_alone <= prbs_lock_alone + 1;
  end

  final
    if (prbs_lock_alone != 0) begin
      $display("cover: status_run_change_alone %0d", run_alone);
      $display("cover: status_prbs_lock_change_alone %0d", prbs_lock_alone);
    end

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
  // offset lies in the usable window, no write may reach the slot being read
  // in cycles 0 to slot_read_last. The window is the bin arithmetic of the
  // minimum-latency rule, taken in time from the pulse strobe: the arming
  // word is sampled (4 + d) to (7 + d) word periods after it, plus the pulse
  // path budget for a link edge that takes the pulse one edge late. Times are
  // measured rather than counted in window positions, because such a link may
  // calibrate on the late edge and run on the early one.
  // The slot-to-system constraint charges the same budget, so the end-of-frame
  // write of the frame being read is allowed up to 0.30 ns after the strobe
  // edge. It is captured at the end of cycle 0 like any earlier write.
  localparam realtime WORD_PERIOD = 3125ps;
  localparam realtime PULSE_BUDGET = 300ps;
  localparam logic [16*NUM_CAND+24:0] EOF_BIT_EN = {9'h1FF, {(16 * NUM_CAND + 16) {1'b0}}};

  int sys_cycle = 99;
  int chk_delay = 0;
  int chk_offset = 0;
  int issue_seq = 0;  // pulses issued
  int start_seq = -1;  // pulse that the last start belongs to
  realtime issue_time = 0.0;  // strobe edge of the last pulse
  realtime strobe_time = 0.0;  // last strobe edge
  realtime link_edge_time = 0.0;  // last link edge
  realtime chk_arm_time = 0.0;  // arming word sample after the pulse strobe

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      sys_cycle <= 99;
    end else begin
      sys_cycle <= tim_last ? 0 : sys_cycle + 1;
      if (tim_last) strobe_time <= $realtime;
      if (tim_last && tim_align_start) begin
        chk_offset <= int'(cfg_rd_offset);
        issue_time <= $realtime;
        issue_seq  <= issue_seq + 1;
      end
    end
  end

  // The start edge follows the edge that sampled the arming word.
  always @(posedge lnk_clk) begin
    if (lrx_rst_n && sbf_pulse_det) chk_delay <= int'(cfg_wr_delay);
    if (lrx_rst_n && sbf_start) begin
      chk_arm_time <= link_edge_time - issue_time;
      start_seq <= issue_seq;
    end
    link_edge_time <= $realtime;
  end

  // The read ends (slot_read_last + 1) * 8/11 word periods after the strobe.
  function automatic bit usable(int delay, int offset, realtime arm_time);
    int n_min = (16 + delay + 7) / 8;
    int n_max = (11 * (76 + delay - NUM_CAND) - 8 * (slot_read_last + 1)) / 88;
    int n = (8 - offset) % 8;
    if (n < n_min) n += 8;
    return arm_time >= (4 + delay) * WORD_PERIOD &&
        arm_time < (7 + delay) * WORD_PERIOD + PULSE_BUDGET && n <= n_max;
  endfunction

  function automatic bit budget_write();
    return sys_cycle == 0 && sbf_wr_bit_en == EOF_BIT_EN && $realtime - strobe_time <= PULSE_BUDGET;
  endfunction

  wire chk_in_read = sys_cycle <= slot_read_last;
  wire chk_enable = (start_seq == issue_seq) && usable(chk_delay, chk_offset, chk_arm_time);
  wire chk_meet = |sbf_wr_bit_en && sbf_wr_ptr_r == sbf_rd_ptr_r && chk_in_read && chk_enable;

  a_read_meets_write :
  assert property (@(posedge lnk_clk) disable iff (!lrx_rst_n || !rst_sys_n)
      !(chk_meet && !budget_write()));

  // Writes allowed by the budget, counted so that a test can show it reached them
  int budget_writes = 0;

  always @(posedge lnk_clk) begin
    if (lrx_rst_n && rst_sys_n && chk_meet && budget_write()) budget_writes <= budget_writes + 1;
  end

  final
    if (budget_writes != 0) $display("sync-buf-budget: %m end-of-frame writes %0d", budget_writes);

  // HELPER INVARIANTS OF THE PROOF
  // The proof gives these registers as functions of its time base. Here
  // the same relations are counted in link words and strobes, so they also
  // hold when a clock stops or a reset comes in traffic.
  wire pulse_in = smp_sync_buf.tim_align_pulse;
  wire sync_meta = smp_sync_buf.u_pulse_sync.sync_meta_r;
  wire sync_q = smp_sync_buf.u_pulse_sync.sync_q_r;
  wire pulse_seen = smp_sync_buf.sbf_pulse_seen_r;
  wire locked = smp_sync_buf.lrx_locked;

  // Pulse samples. The first register takes the pulse input when it did
  // not change from the falling edge before a rising edge up to that edge,
  // and each later register takes the one before it. A change in the time
  // step of the edge may be seen either way by the design, and one that
  // comes after this process in that time step is caught by the change
  // process itself.
  realtime pulse_change = -1.0;  // last change of the pulse input
  realtime fall_time = -1.0;
  realtime rise_time = -1.0;
  logic edge_hit = 1'b0;  // change in the time step of the last rising edge
  logic pulse_mid = 1'b0;  // input at the last falling edge
  logic sample_value = 1'b0;  // input before the last rising edge
  logic sample_ok = 1'b0;  // and it was stable
  logic sync_meta_d = 1'b0;
  logic sync_q_d = 1'b0;
  logic link_edges_ok = 1'b0;  // one rising edge seen since the reset

  // Times are set at once, so a change later in the time step of an edge
  // sees the edge. Verilator 5.052 does not run a process on a plain change
  // of pulse_in, so both of its edges are named.
  /* verilator lint_off BLKSEQ */
  always @(posedge pulse_in or negedge pulse_in) begin
    pulse_change = $realtime;
    if ($realtime == rise_time) edge_hit = 1'b1;
  end

  always @(negedge lnk_clk) begin
    pulse_mid <= pulse_in;
    fall_time <= $realtime;
  end

  always @(posedge lnk_clk or negedge lrx_rst_n) begin
    if (!lrx_rst_n) begin
      sample_ok <= 1'b0;
      link_edges_ok <= 1'b0;
    end else begin
      rise_time = $realtime;
      edge_hit  = 1'b0;
      sample_ok <= pulse_change < fall_time;
      sample_value <= pulse_mid;
      sync_meta_d <= sync_meta;
      sync_q_d <= sync_q;
      link_edges_ok <= 1'b1;
    end
  end
  /* verilator lint_on BLKSEQ */

  a_pulse_sample :
  assert property (@(posedge lnk_clk) disable iff (!lrx_rst_n)
      !(link_edges_ok && sample_ok && !edge_hit) || sync_meta == sample_value);

  a_pulse_shift :
  assert property (@(posedge lnk_clk) disable iff (!lrx_rst_n)
      !link_edges_ok || (sync_q == sync_meta_d && pulse_seen == sync_q_d));

  // Arm count, run flag and write pointer, counted in words from the
  // detection and in end-of-frame words from the start.
  int arm_words = 0;
  logic arm_open = 1'b0;  // detected, not started
  logic run_expect = 1'b0;
  logic [2:0] frames = 3'd0;

  always @(posedge lnk_clk or negedge lrx_rst_n) begin
    if (!lrx_rst_n) begin
      arm_words <= 0;
      arm_open <= 1'b0;
      run_expect <= 1'b0;
      frames <= 3'd0;
    end else begin
      arm_words <= sbf_pulse_det ? 0 : arm_words + 1;
      if (sbf_pulse_det) arm_open <= 1'b1;
      else if (sbf_start) arm_open <= 1'b0;
      if (sbf_pulse_det || !locked) run_expect <= 1'b0;
      else if (sbf_start) run_expect <= 1'b1;
      if (sbf_start) frames <= 3'd0;
      else if (run_expect && lrx_eof_pos) frames <= frames + 3'd1;
    end
  end

  wire [3:0] arm_left = (arm_words < 8 + chk_delay) ? 4'(8 + chk_delay - arm_words) : 4'd0;

  a_arm_count :
  assert property (@(posedge lnk_clk) disable iff (!lrx_rst_n)
      sbf_arm_cnt_r == (arm_open ? arm_left : 4'd0));

  a_run :
  assert property (@(posedge lnk_clk) disable iff (!lrx_rst_n) sbf_run_r == run_expect);

  a_wr_count :
  assert property (@(posedge lnk_clk) disable iff (!lrx_rst_n) !sbf_run_r || sbf_wr_ptr_r == frames);

  // Read pointer, counted in strobes from the alignment strobe
  logic [2:0] strobes = 3'd0;
  logic rd_known = 1'b0;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      strobes  <= 3'd0;
      rd_known <= 1'b0;
    end else if (tim_last) begin
      strobes  <= tim_align_start ? 3'd0 : strobes + 3'd1;
      rd_known <= rd_known || tim_align_start;
    end
  end

  a_rd_count :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      !rd_known || sbf_rd_ptr_r == 3'(chk_offset + int'(strobes)));

endmodule
