// Proof harness of smp_sync_buf: no write reaches the slot being read before the last slice, for any offset in the usable window.
module smp_sync_buf_fv #(
    parameter NUM_CAND = 2,
    parameter NUM_BARREL = 32,
    parameter NUM_ENDCAP = 72
) ();

  `include "smp_build.vh"

  // The slot is read up to the end of the cycle in which the last slice
  // takes its keys, cycle 4 in the large build and 5 in the small one.
  localparam integer READ_LAST = SMP_SLICE_START + 3;

  // TIME BASE
  // One global step is 1/88 of a crossing: eleven steps per link word and
  // eight per system cycle. The system clock, the phase and the link clock
  // are decoded from the step within the crossing, and the link clock is
  // shifted by a free constant, so both clocks keep their ratio and any
  // relative phase.
  localparam [6:0] STEPS = 7'd88;

  wire [6:0] sys_time;  // step within the crossing
  wire [2:0] xing_age;  // crossings since power-up, saturating at 7
  wire [2:0] xing_count;  // crossings since power-up, modulo 8
  wire [6:0] lnk_shift;
  wire [2:0] delay;
  wire [3:0] n_read;
  wire meta;  // first pulse sample resolves low

  smp_sync_buf_fv_time u_time (
      .sys_time  (sys_time),
      .xing_age  (xing_age),
      .xing_count(xing_count),
      .lnk_shift (lnk_shift),
      .delay     (delay),
      .n_read    (n_read),
      .meta      (meta)
  );

  always @* assume (lnk_shift < STEPS);

  wire [7:0] lnk_sum = {1'b0, sys_time} + {1'b0, lnk_shift};
  wire [6:0] lnk_time = (lnk_sum >= {1'b0, STEPS}) ? lnk_sum[6:0] - STEPS : lnk_sum[6:0];
  reg  [3:0] lnk_sub;
  reg  [2:0] pos_now;

  always @* begin
    pos_now = 3'd0;
    lnk_sub = lnk_time[3:0];
    for (int w = 1; w < 8; w++) begin
      if (lnk_time >= 7'(11 * w)) begin
        pos_now = 3'(w);
        lnk_sub = 4'(lnk_time - 7'(11 * w));
      end
    end
  end

  wire [3:0] phase = sys_time[6:3];
  wire clk_sys = sys_time[2:0] < 3'd4;
  wire lnk_clk = lnk_sub < 4'd5;
  wire lnk_rise_next = lnk_sub == 4'd10;

  // RESETS
  // Both domains are in reset for the first 12 steps.
  wire rst_n = xing_age != 3'd0 || sys_time >= 7'd12;

  // CONFIGURATION
  // n is the number of crossings from the pulse to the read of slot 0. The
  // usable window follows from the bin arithmetic: the frame in slot 0 has
  // its end-of-frame word written at E + (11 + d + j) word periods, with E
  // within one word after the pulse and j from 2 to 4. The slot is read
  // from the strobe to the end of cycle READ_LAST, 8 * (READ_LAST + 1) / 11
  // word periods later.
  localparam [11:0] READ_STEPS = 8 * (READ_LAST + 1);
  wire [3:0] n_min = (delay == 3'd0) ? 4'd2 : 4'd3;
  wire [11:0] n_max_num = 12'd11 * (12'd76 + {9'd0, delay} - NUM_CAND) - READ_STEPS;
  wire [11:0] n_max_full = n_max_num / 12'd88;
  wire [3:0] n_max = n_max_full[3:0];
  wire [3:0] offset_full = 4'd8 - n_read;
  wire [2:0] offset = offset_full[2:0];

  always @* assume (n_read >= n_min && n_read <= n_max);

  // TIMING UNIT
  // The pulse is requested in crossing 0, so the pulse crossing is crossing
  // 1 and the pulse is high in its cycles 0 to 3.
  wire tim_last = phase == 4'd10;
  wire tim_align_start = tim_last && xing_age == 3'd0;
  wire pulse = xing_age == 3'd1 && phase < 4'd4;

  // RECEIVER
  // A locked link with its end-of-frame word at a free position.
  localparam [2:0] EOF_POS = NUM_CAND + 1;
  wire eof_now = pos_now == EOF_POS;
  wire [NUM_CAND:0] field_en;

  genvar k;
  generate
    for (k = 0; k <= NUM_CAND; k = k + 1) begin : g_field
      localparam [2:0] FIELD_POS = k;
      assign field_en[k] = pos_now == FIELD_POS;
    end
  endgenerate

  // ARMING POSITION
  // E is the first link edge that samples the pulse, at step 89 to 99 of
  // the run, since an edge takes the value of the step before it. The word
  // after E is e_word, and j is the distance from E + 2 + d to the first
  // end-of-frame word.
  reg [3:0] e_wait;

  always @* begin
    e_wait = 4'd0;
    for (int i = 10; i >= 0; i--) begin
      if ((8'd89 + 8'(i) + {1'b0, lnk_shift}) % 8'd11 == 8'd0) e_wait = 4'(i);
    end
  end

  wire [6:0] e_step = 7'd1 + {3'd0, e_wait};  // step of E within crossing 1
  wire [7:0] e_sum = {1'b0, e_step} + {1'b0, lnk_shift};
  wire [6:0] e_time = (e_sum >= {1'b0, STEPS}) ? e_sum[6:0] - STEPS : e_sum[6:0];
  wire [2:0] e_word = 3'(e_time / 7'd11);
  wire [2:0] arm_pos = EOF_POS - e_word - 3'd2 - delay;

  // Calibration leaves j = 3, and a PHY reset moves it by one either way.
  always @* assume (arm_pos >= 3'd2 && arm_pos <= 3'd4);

  // A metastable first sample hides the pulse from the design at E.
  wire pulse_to_design = pulse && !(meta && sys_time < e_step);

  // DESIGN
  // The slot model returns the write address, any write enable and the read
  // address on the candidate bits, so the harness sees them at the ports.
  wire [16*NUM_CAND-1:0] sbf_rd_cand;
  wire [15:0] sbf_rd_flags;
  wire [7:0] sbf_rd_crc;
  wire sbf_rd_err;
  wire sbf_up;
  wire sbf_down_set;
  wire [8:0] sbf_status;
  wire sbf_align_req;
  wire sbf_snap_req_t;
  wire sbf_clear_req_t;

  smp_sync_buf #(
      .NUM_CAND(NUM_CAND)
  ) u_dut (
      .lnk_clk        (lnk_clk),
      .lrx_rst_n      (rst_n),
      .lrx_live       (1'b1),
      .lrx_word       (16'h0000),
      .lrx_locked     (1'b1),
      .lrx_prbs_lock  (1'b0),
      .lrx_eof_pos    (eof_now),
      .lrx_eof_ok     (eof_now),
      .lrx_field_en   (field_en),
      .lrx_frame_err  (1'b0),
      .lrx_snap_ack   (1'b0),
      .cfg_wr_delay   (delay),
      .clk_sys        (clk_sys),
      .rst_sys_n      (rst_n),
      .tim_last       (tim_last),
      .tim_tick       (1'b0),
      .tim_status_valid(1'b1),
      .tim_align_pulse(pulse_to_design),
      .tim_align_start(tim_align_start),
      .tim_align_pend (1'b0),
      .cfg_rd_offset  (offset),
      .cfg_auto       (1'b0),
      .cfg_prbs       (1'b0),
      .reg_snap_req   (1'b0),
      .reg_cnt_clr    (1'b0),
      .sbf_snap_req_t (sbf_snap_req_t),
      .sbf_clear_req_t(sbf_clear_req_t),
      .sbf_rd_cand    (sbf_rd_cand),
      .sbf_rd_flags   (sbf_rd_flags),
      .sbf_rd_crc     (sbf_rd_crc),
      .sbf_rd_err     (sbf_rd_err),
      .sbf_up         (sbf_up),
      .sbf_down_set   (sbf_down_set),
      .sbf_status     (sbf_status),
      .sbf_prbs_lock  (),
      .sbf_align_req  (sbf_align_req)
  );

  wire [2:0] wr_addr = sbf_rd_cand[2:0];
  wire wr_any = sbf_rd_cand[3];
  wire [2:0] rd_addr = sbf_rd_cand[6:4];

  // LINK WORD COUNT
  // Words since power-up, taken from the crossing count and the link time,
  // so it needs no counter of its own. word_mod wraps at 64 words.
  wire lnk_carry = lnk_sum >= {1'b0, STEPS};
  wire [6:0] word_abs = {xing_age, pos_now} + (lnk_carry ? 7'd8 : 7'd0);
  wire [5:0] word_mod = {xing_count, pos_now} + (lnk_carry ? 6'd8 : 6'd0);

  // Words that follow edge E, the edge that loads the arm count and the
  // start edge. From crossing 5 on every configuration of the window has
  // started and word_abs no longer counts.
  wire e_carry = e_sum >= {1'b0, STEPS};
  wire [6:0] word_e = 7'd8 + {4'd0, e_word} + (e_carry ? 7'd8 : 7'd0);
  wire [6:0] word_load = word_e + 7'd2 + {6'd0, meta};
  wire [6:0] word_start = word_e + 7'd3 + {4'd0, delay} + {4'd0, arm_pos};
  wire started = xing_age >= 3'd5 || word_abs >= word_start;
  wire [5:0] since_start = word_mod - word_start[5:0];

  // PULSE SAMPLES
  // Sample n is the value that the n-th latest link edge took, from the
  // step before that edge. Only crossing 1 carries the pulse.
  function automatic logic pulse_sample(input integer n);
    integer at;
    begin
      at = integer'(sys_time) - integer'(lnk_sub) - 1 - 11 * (n - 1);
      pulse_sample = xing_age == 3'd1 && at >= (meta ? integer'(e_step) : 0) && at < 32;
    end
  endfunction

  // HELPER INVARIANTS
  // Each register of the pointer paths as a function of the time base and
  // the configuration. With them the property holds at depth 1.
  wire [2:0] rd_expect = (xing_age == 3'd0) ? 3'd0 : offset + xing_count - 3'd1;
  wire [3:0] arm_expect = (!started && word_abs >= word_load) ?
      4'd8 + {1'b0, delay} - 4'(word_abs - word_load) : 4'd0;
  wire [2:0] wr_expect = started ? since_start[5:3] : 3'd0;

  always @* begin
    a_time : assert (sys_time < STEPS);
    a_count : assert (xing_age == 3'd7 || xing_count == xing_age);
    if (rst_n) begin
      a_sync_meta : assert (u_dut.u_pulse_sync.sync_meta_r == pulse_sample(1));
      a_sync_q : assert (u_dut.u_pulse_sync.sync_q_r == pulse_sample(2));
      a_pulse_seen : assert (u_dut.sbf_pulse_seen_r == pulse_sample(3));
      a_arm_count : assert (u_dut.sbf_arm_cnt_r == arm_expect);
      a_run : assert (u_dut.sbf_run_r == started);
      a_wr_ptr : assert (u_dut.sbf_wr_ptr_r == wr_expect);
      a_rd_ptr : assert (u_dut.sbf_rd_ptr_r == rd_expect);
    end
  end

  // PROPERTY
  // Values are those before the next global step. A link edge at that step
  // writes the slot when any write enable is set. The read of a crossing
  // lasts from its strobe edge to the edge that ends cycle READ_LAST. A write
  // at the strobe edge itself is allowed, one at the edge that ends cycle
  // READ_LAST is not.
  wire write_next = lnk_rise_next && wr_any;
  wire in_read = xing_age != 3'd0 && phase <= READ_LAST[3:0];

  always @* begin
    if (rst_n) a_no_meet : assert (!(write_next && wr_addr == rd_addr && in_read));
  end

  // REACHABILITY
  // Both ends of the arming positions, the metastable sample and the oldest
  // offset of the largest delay are left open by the assumptions.
  wire writing = u_dut.sbf_run_r && write_next;

  always @* begin
    if (rst_n) begin
      c_early : cover (writing && arm_pos == 3'd2 && meta);
      c_late : cover (writing && arm_pos == 3'd4 && !meta);
      c_oldest : cover (writing && n_read == n_max && delay == 3'd7);
    end
  end

endmodule
