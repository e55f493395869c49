// Checker of smp_l1: stream handshake, descriptor pointers, copy schedule, readout rate, event order, busy, error reports and progress.
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off PROCASSINIT */
module smp_l1_chk #(
    parameter int NUM_LINKS = 24,
    parameter int COLS = (NUM_LINKS > 64) ? 2 : 1  // macro columns of a memory word
) (
    input logic clk_sys,
    input logic rst_sys_n,
    input logic [3:0] tim_phase,
    input logic tim_strobe,
    input logic tim_l1a,
    input logic tim_ecr,
    input logic busy,
    input logic [63:0] ro_tdata,
    input logic ro_tvalid,
    input logic ro_tready,
    input logic ro_tlast,
    input logic [3:0] l1_stored_q,
    input logic [3:0] l1_wr_ptr_q,
    input logic [3:0] l1_copy_ptr_q,
    input logic [3:0] l1_rd_ptr_q,
    input logic l1_accept,
    input logic l1_refuse,
    input logic l1_wr_ovf,
    input logic [15:0] l1_ovf_q,
    input logic l1_sticky_q,
    input logic l1_busy_q,
    input logic l1_copy_q,
    input logic l1_pm_rd,
    input logic l1_dm_wr,
    input logic [1:0] l1_copy_win,
    input logic l1_copy_done,
    input logic [COLS-1:0] l1_ecc_corr_q,
    input logic [COLS-1:0] l1_ecc_unc_q,
    input logic l1_rec_play_q,
    input logic [COLS-1:0] l1_par_err_q,
    input logic [15:0] l1_corr_cnt_q,
    input logic [15:0] l1_unc_cnt_q,
    input logic [15:0] l1_par_cnt_q,
    input logic l1_wr_ecc_cnt,
    input logic l1_wr_par_cnt,
    input logic [2:0] l1_err_sticky_q,
    input logic l1_cmd_inj,
    input logic l1_cmd_par,
    input logic l1_inj_pend_q,
    input logic l1_par_pend_q,
    input logic l1_inj_taken,
    input logic l1_par_taken,
    input logic l1_ro_pop,
    input logic l1_head_ready
);

  localparam int RB = (NUM_LINKS > 64) ? 11 : 10;  // beats per record

  wire [3:0] in_fifo = l1_wr_ptr_q - l1_rd_ptr_q;
  wire [3:0] uncopied = l1_wr_ptr_q - l1_copy_ptr_q;
  wire [3:0] copied = l1_copy_ptr_q - l1_rd_ptr_q;

  // STREAM HANDSHAKE
  a_valid_held :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      ro_tvalid && !ro_tready |=> ro_tvalid);

  a_data_held :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      ro_tvalid && !ro_tready |=> $stable(ro_tdata) && $stable(ro_tlast));

  // The first edge in reset may still see the initial state.
  logic chk_started = 1'b0;

  always @(posedge clk_sys) chk_started <= 1'b1;

  a_valid_reset :
  assert property (@(posedge clk_sys) chk_started && !rst_sys_n && $past(
      !rst_sys_n
  ) |-> !ro_tvalid);

  // DESCRIPTOR FIFO
  // Events leave the FIFO before they stop counting as stored, so the FIFO
  // never holds more than the stored count.
  a_fifo_bound :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) in_fifo <= 4'd8);

  a_fifo_stored :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) in_fifo <= l1_stored_q);

  a_stored_bound :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) l1_stored_q <= 4'd8);

  a_push_room :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) l1_accept |-> in_fifo < 4'd8);

  a_copy_order :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      uncopied <= 4'd2 && copied <= in_fifo);

  a_pop_copied :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) l1_ro_pop |-> copied != 4'd0);

  // COPY SCHEDULE
  a_copy_in_crossing :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) tim_strobe |-> !l1_copy_q);

  a_copy_reads :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      l1_pm_rd |-> tim_phase >= 4'd2 && tim_phase <= 4'd7);

  a_copy_writes :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      l1_dm_wr |-> l1_copy_q && tim_phase >= 4'd4 && tim_phase <= 4'd2 * 4'(l1_copy_win) + 4'd3);

  a_copy_stage :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) l1_pm_rd |-> ##2 l1_dm_wr);

  a_copy_no_stray :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) l1_dm_wr |-> $past(l1_pm_rd, 2));

  a_copy_done :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      l1_copy_done |-> tim_phase == 4'd2 * 4'(l1_copy_win) + 4'd3);

  // READOUT RATE
  // A cycle without a beat offered comes two cycles after a cycle in which no
  // copied beat was left to issue or the copy wrote the data memory.
  a_rate :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      !ro_tvalid |-> $past(!l1_head_ready || l1_dm_wr, 2));

  // BUSY BEFORE FULL
  a_refuse_busy :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) l1_refuse |-> $past(l1_busy_q));

  a_refuse_full :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      l1_refuse |-> l1_stored_q == 4'd8);

  // EVENT REFERENCE
  // Stored events and event numbers kept from the port rules alone, the
  // same reference as the readout proof with full event numbers.
  logic ref_on;
  logic ref_seen;
  logic [3:0] ref_stored;
  logic ref_last_xfer;
  logic [23:0] ref_evn;
  logic [23:0] ref_events[0:7];
  logic [3:0] ref_push;
  logic [3:0] ref_pop;
  logic ref_in_event;
  logic [5:0] ref_beats;
  logic [5:0] ref_event_beats;

  wire ref_arrive = tim_l1a && ref_on && !ref_seen;
  wire ref_refuse = ref_arrive && ref_stored == 4'd8;
  wire ref_accept = ref_arrive && ref_stored != 4'd8;
  wire ref_xfer = ro_tvalid && ro_tready;
  wire ref_header = ref_xfer && !ref_in_event;
  wire [23:0] ref_evn_base = tim_ecr ? 24'd0 : ref_evn;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      ref_on <= 1'b0;
      ref_seen <= 1'b0;
      ref_stored <= 4'd0;
      ref_last_xfer <= 1'b0;
      ref_evn <= 24'd0;
      ref_push <= 4'd0;
      ref_pop <= 4'd0;
      ref_in_event <= 1'b0;
      ref_beats <= 6'd0;
      ref_event_beats <= 6'd0;
    end else begin
      if (tim_strobe) ref_on <= 1'b1;
      if (tim_strobe) ref_seen <= 1'b0;
      else if (tim_l1a && ref_on) ref_seen <= 1'b1;
      ref_stored <= ref_stored + {3'd0, ref_accept} - {3'd0, ref_last_xfer};
      ref_last_xfer <= ref_xfer && ro_tlast;
      ref_evn <= ref_evn_base + {23'd0, ref_arrive};
      if (ref_accept) begin
        ref_events[ref_push[2:0]] <= ref_evn_base;
        ref_push <= ref_push + 4'd1;
      end
      if (ref_header) begin
        ref_pop <= ref_pop + 4'd1;
        ref_event_beats <= 6'd1 + 6'(ro_tdata[37:36]) * 6'(RB);
      end
      if (ref_xfer) begin
        ref_in_event <= !ro_tlast;
        ref_beats <= ro_tlast ? 6'd0 : ref_beats + 6'd1;
      end
    end
  end

  // READOUT ORDER, LOSS AND BUSY
  a_busy_before_full :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) ref_refuse |-> $past(busy));

  a_no_spurious :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) ref_header |-> ref_pop != ref_push);

  a_order :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      ref_header |-> ro_tdata[23:0] == ref_events[ref_pop[2:0]]);

  a_window :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      ref_header |-> ro_tdata[37:36] != 2'd0);

  a_last_beat :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      ref_xfer && ref_in_event |-> ro_tlast == (ref_beats + 6'd1 == ref_event_beats));

  a_header_not_last :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) ref_header |-> !ro_tlast);

  a_shadow_bound :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      ref_stored <= 4'd8 && 4'(ref_push - ref_pop) <= ref_stored);

  a_stored_match :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) l1_stored_q == ref_stored);

  // HEADER TIMING
  // A header is offered two cycles after its event is copied at the
  // earliest, so the copy pointer of two cycles before is past it.
  logic [3:0] ref_copy_ptr_d1;
  logic [3:0] ref_copy_ptr_d2;

  always @(posedge clk_sys) begin
    ref_copy_ptr_d1 <= l1_copy_ptr_q;
    ref_copy_ptr_d2 <= ref_copy_ptr_d1;
  end

  wire [3:0] ref_copied_d2 = ref_copy_ptr_d2 - ref_pop;

  a_header_after_copy :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      ro_tvalid && !ref_in_event |-> ref_copied_d2 != 4'd0 && ref_copied_d2 <= 4'd8);

  // HEADER FLAGS
  // Errors reported in the cycle after a derandomizer write belong to the
  // event in the slot that the write went to.
  logic [2:0] ref_wr_slot;
  logic [2:0] ref_flags[0:7];  // {PLAYBACK, UNCORRECTABLE, CORRECTED} per slot

  wire ref_report = |{l1_ecc_corr_q, l1_ecc_unc_q, l1_rec_play_q};

  always @(posedge clk_sys) begin
    ref_wr_slot <= l1_copy_ptr_q[2:0];
    for (int s = 0; s < 8; s++) begin
      if (ref_accept && ref_push[2:0] == 3'(s)) ref_flags[s] <= 3'd0;
      else if (ref_report && ref_wr_slot == 3'(s))
        ref_flags[s] <= ref_flags[s] | {l1_rec_play_q, (|l1_ecc_unc_q), (|l1_ecc_corr_q)};
    end
  end

  a_report_after_write :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) ref_report |-> $past(l1_dm_wr));

  a_header_flags :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      ro_tvalid && !ref_in_event |-> ro_tdata[52:50] == ref_flags[ref_pop[2:0]]);

  a_header_zero :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      ro_tvalid && !ref_in_event |-> ro_tdata[63:53] == '0);

  // ERROR COUNTERS
  // Counters only move up and stop at 65535 until a write clears them.
  a_corr_count :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      !l1_wr_ecc_cnt |=> l1_corr_cnt_q >= $past(l1_corr_cnt_q));

  a_unc_count :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      !l1_wr_ecc_cnt |=> l1_unc_cnt_q >= $past(l1_unc_cnt_q));

  a_par_count :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      !l1_wr_par_cnt |=> l1_par_cnt_q >= $past(l1_par_cnt_q));

  a_corr_step :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      !l1_wr_ecc_cnt |=> 17'(l1_corr_cnt_q) == ((17'($past(l1_corr_cnt_q)) +
      17'($countones($past(l1_ecc_corr_q))) > 17'hffff) ? 17'hffff :
      17'($past(l1_corr_cnt_q)) + 17'($countones($past(l1_ecc_corr_q)))));

  a_unc_step :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      !l1_wr_ecc_cnt |=> 17'(l1_unc_cnt_q) == ((17'($past(l1_unc_cnt_q)) +
      17'($countones($past(l1_ecc_unc_q))) > 17'hffff) ? 17'hffff :
      17'($past(l1_unc_cnt_q)) + 17'($countones($past(l1_ecc_unc_q)))));

  a_par_step :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      !l1_wr_par_cnt |=> 17'(l1_par_cnt_q) == ((17'($past(l1_par_cnt_q)) +
      17'($countones($past(l1_par_err_q))) > 17'hffff) ? 17'hffff :
      17'($past(l1_par_cnt_q)) + 17'($countones($past(l1_par_err_q)))));

  a_ovf_step :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      !l1_wr_ovf |=> l1_ovf_q == (($past(l1_refuse) && $past(l1_ovf_q) != 16'hffff) ?
      $past(l1_ovf_q) + 16'd1 : $past(l1_ovf_q)));

  // A clear leaves the count of the events of its own cycle.
  a_ecc_cnt_clear :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      l1_wr_ecc_cnt |=> l1_corr_cnt_q == 16'($countones($past(l1_ecc_corr_q))) &&
      l1_unc_cnt_q == 16'($countones($past(l1_ecc_unc_q))));

  a_par_cnt_clear :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      l1_wr_par_cnt |=> l1_par_cnt_q == 16'($countones($past(l1_par_err_q))));

  a_ovf_clear :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      l1_wr_ovf |=> l1_ovf_q == 16'($past(l1_refuse)));

  // STICKY FLAGS
  // An event sets its flag whatever W1C meets it.
  wire [2:0] err_event = {(|l1_par_err_q), (|l1_ecc_unc_q), (|l1_ecc_corr_q)};

  a_err_sticky_set :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      err_event != 3'd0 |=> (l1_err_sticky_q & $past(err_event)) == $past(err_event));

  a_ovf_sticky_set :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) l1_refuse |=> l1_sticky_q);

  // INJECTION
  // A pending flip clears in the cycle after it is taken unless a new
  // command arms it again, and it is taken only by a read or write of the
  // copy, never in the completing cycle of its command.
  a_inj_clear :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      l1_inj_taken && !l1_cmd_inj |=> !l1_inj_pend_q);

  a_inj_hold :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      l1_inj_pend_q && !l1_inj_taken |=> l1_inj_pend_q);

  a_inj_take :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      l1_inj_taken |-> l1_pm_rd && l1_inj_pend_q && !$past(l1_cmd_inj));

  a_par_clear :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      l1_par_taken && !l1_cmd_par |=> !l1_par_pend_q);

  a_par_hold :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      l1_par_pend_q && !l1_par_taken |=> l1_par_pend_q);

  a_par_take :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      l1_par_taken |-> l1_dm_wr && l1_par_pend_q && !$past(l1_cmd_par));

  // PROGRESS
  // An event leaves within the bound of the specification when ro_tready is
  // high in every cycle from its accept on. The L1A was sampled at the port
  // one cycle before tim_l1a, so the age is 2 in the cycle after the accept.
  `include "dv/checkers/smp_l1_bound.svh"

  localparam int BOUND = l1_bound(3, RB);

  logic [9:0] ref_age[0:7];
  logic [7:0] ref_covered;

  wire [3:0] ref_outstanding = ref_stored - {3'd0, ref_last_xfer};
  wire [2:0] ref_oldest = ref_push[2:0] - ref_outstanding[2:0];

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      ref_covered <= 8'd0;
    end else begin
      for (int s = 0; s < 8; s++) begin
        if (ref_accept && ref_push[2:0] == 3'(s)) begin
          ref_age[s] <= 10'd2;
          ref_covered[s] <= ro_tready;
        end else begin
          if (ref_age[s] != 10'h3ff) ref_age[s] <= ref_age[s] + 10'd1;
          ref_covered[s] <= ref_covered[s] && ro_tready;
        end
      end
    end
  end

  for (genvar s = 0; s < 8; s++) begin : g_progress
    wire live = {1'b0, 3'(s) - ref_oldest} < ref_outstanding;

    a_progress :
    assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
        live && ref_covered[s] |-> ref_age[s] <= 10'(BOUND));
  end

endmodule
