// Synchronization buffer: eight frame slots, write side on the link clock, read side and link state on the system clock.
module smp_sync_buf #(
    parameter integer NUM_CAND = 2
) (
    // LINK DOMAIN
    input lnk_clk,
    input lrx_rst_n,
    input lrx_live,
    input [15:0] lrx_word,
    input lrx_locked,
    input lrx_prbs_lock,
    input lrx_eof_pos,
    input lrx_eof_ok,
    input [NUM_CAND:0] lrx_field_en,
    input lrx_frame_err,
    input lrx_snap_ack,
    input [2:0] cfg_wr_delay,

    // SYSTEM DOMAIN
    input clk_sys,
    input rst_sys_n,
    input tim_last,
    input tim_tick,
    input tim_status_valid,
    input tim_align_pulse,
    input tim_align_start,
    input tim_align_pend,
    input [2:0] cfg_rd_offset,
    input cfg_auto,
    input cfg_prbs,
    input reg_snap_req,
    input reg_cnt_clr,
    output sbf_snap_req_t,
    output sbf_clear_req_t,
    output [16*NUM_CAND-1:0] sbf_rd_cand,
    output [15:0] sbf_rd_flags,
    output [7:0] sbf_rd_crc,
    output sbf_rd_err,
    output sbf_up,
    output sbf_down_set,
    output [8:0] sbf_status,
    output sbf_prbs_lock,
    output sbf_align_req
);

  `include "smp_defs.vh"
  `include "smp_regmap.vh"

  // SLOT LAYOUT
  localparam integer WORDS = NUM_CAND + 1;  // candidate words and the flags word
  localparam integer CRC_LSB = 16 * WORDS;
  localparam integer ERR_BIT = CRC_LSB + 8;
  localparam integer SLOT_W = ERR_BIT + 1;
  localparam [3:0] ARM_OPEN = 4'd8;  // arm count of the first window position

  // WRITE SIDE: PULSE DETECTION
  wire sbf_pulse_s;
  reg  sbf_pulse_seen_r;

  smp_sync u_pulse_sync (
      .clk   (lnk_clk),
      .rst_n (lrx_rst_n),
      .sync_d(tim_align_pulse),
      .sync_q(sbf_pulse_s)
  );

  always @(posedge lnk_clk or negedge lrx_rst_n) begin
    if (!lrx_rst_n) begin
      sbf_pulse_seen_r <= 1'b0;
    end else begin
      sbf_pulse_seen_r <= sbf_pulse_s;
    end
  end

  wire sbf_pulse_det = sbf_pulse_s && !sbf_pulse_seen_r;

  // WRITE SIDE: ARM WINDOW
  // The count is loaded with 8 + WR_DELAY at the edge after detection and
  // counts down. The window holds the eight words seen with counts 8 to 1.
  reg [3:0] sbf_arm_cnt_r;
  reg sbf_run_r;
  reg sbf_missed_r;
  reg [SMP_PTR_W-1:0] sbf_wr_ptr_r;

  wire sbf_window = (sbf_arm_cnt_r != 4'd0) && (sbf_arm_cnt_r <= ARM_OPEN);
  wire sbf_start = sbf_window && lrx_eof_ok;

  always @(posedge lnk_clk or negedge lrx_rst_n) begin
    if (!lrx_rst_n) begin
      sbf_arm_cnt_r <= 4'd0;
    end else if (sbf_pulse_det) begin
      sbf_arm_cnt_r <= ARM_OPEN + {1'b0, cfg_wr_delay};
    end else if (sbf_start) begin
      sbf_arm_cnt_r <= 4'd0;
    end else if (sbf_arm_cnt_r != 4'd0) begin
      sbf_arm_cnt_r <= sbf_arm_cnt_r - 4'd1;
    end
  end

  // WRITE SIDE: RUN AND POINTER
  always @(posedge lnk_clk or negedge lrx_rst_n) begin
    if (!lrx_rst_n) begin
      sbf_run_r <= 1'b0;
      sbf_missed_r <= 1'b0;
      sbf_wr_ptr_r <= {SMP_PTR_W{1'b0}};
    end else begin
      if (sbf_pulse_det || !lrx_locked) begin
        sbf_run_r <= 1'b0;
      end else if (sbf_start) begin
        sbf_run_r <= 1'b1;
      end

      if (sbf_pulse_det) begin
        sbf_missed_r <= 1'b0;
      end else if (sbf_window && (sbf_arm_cnt_r == 4'd1) && !sbf_start) begin
        sbf_missed_r <= 1'b1;
      end

      if (sbf_start) begin
        sbf_wr_ptr_r <= {SMP_PTR_W{1'b0}};
      end else if (sbf_run_r && lrx_eof_pos) begin
        sbf_wr_ptr_r <= sbf_wr_ptr_r + 1'b1;
      end
    end
  end

  // SLOTS
  // Each field is written from the input register as its word arrives. The
  // end-of-frame word writes the CRC byte and the error bit of the period.
  wire [SLOT_W-1:0] sbf_wr_bit_en;
  wire [SLOT_W-1:0] sbf_wr_data;
  wire [SLOT_W-1:0] sbf_rd_data;
  reg [SMP_PTR_W-1:0] sbf_rd_ptr_r;

  genvar w;
  generate
    for (w = 0; w < WORDS; w = w + 1) begin : g_field
      assign sbf_wr_bit_en[16*w+:16] = {16{sbf_run_r && lrx_field_en[w]}};
      assign sbf_wr_data[16*w+:16]   = lrx_word;
    end
  endgenerate

  assign sbf_wr_bit_en[ERR_BIT:CRC_LSB] = {9{sbf_run_r && lrx_eof_pos}};
  assign sbf_wr_data[ERR_BIT:CRC_LSB]   = {lrx_frame_err, lrx_word[15:8]};

  smp_ram_2c #(
      .DEPTH(SMP_SLOTS),
      .WIDTH(SLOT_W),
      .AW   (SMP_PTR_W)
  ) u_slots (
      .wr_clk   (lnk_clk),
      .wr_addr  (sbf_wr_ptr_r),
      .wr_bit_en(sbf_wr_bit_en),
      .wr_data  (sbf_wr_data),
      .rd_addr  (sbf_rd_ptr_r),
      .rd_data  (sbf_rd_data)
  );

  assign sbf_rd_cand  = sbf_rd_data[16*NUM_CAND-1:0];
  assign sbf_rd_flags = sbf_rd_data[16*NUM_CAND+:16];
  assign sbf_rd_crc   = sbf_rd_data[CRC_LSB+:8];
  assign sbf_rd_err   = sbf_rd_data[ERR_BIT];

  // READ POINTER
  wire sbf_issue = tim_last && tim_align_start;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      sbf_rd_ptr_r <= {SMP_PTR_W{1'b0}};
    end else if (tim_last) begin
      sbf_rd_ptr_r <= tim_align_start ? cfg_rd_offset : sbf_rd_ptr_r + 1'b1;
    end
  end

  // ALIGNMENT BUSY
  // Busy lasts from the pulse until the strobe at which the read pointer
  // advances onto slot 0, the first slot written after the pulse. Slot 0 is
  // written about two crossings after the pulse, so the advance at the end of
  // the pulse crossing (offset 7) is skipped and the next one, eight crossings
  // later, is taken.
  reg sbf_aligning_r;
  reg sbf_pulse_xing_r;  // crossing of the pulse
  wire sbf_reach_slot0 = tim_last && !tim_align_start && !sbf_pulse_xing_r &&
                         (sbf_rd_ptr_r == {SMP_PTR_W{1'b1}});
  wire sbf_busy = tim_align_pend || sbf_aligning_r;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      sbf_aligning_r   <= 1'b0;
      sbf_pulse_xing_r <= 1'b0;
    end else begin
      if (sbf_issue) begin
        sbf_aligning_r <= 1'b1;
      end else if (sbf_reach_slot0) begin
        sbf_aligning_r <= 1'b0;
      end

      if (tim_last) begin
        sbf_pulse_xing_r <= sbf_issue;
      end
    end
  end

  // LINK STATUS
  // The write side never runs in PRBS mode, so the PRBS lock crosses on the
  // bit of RUN. The two never change at one link edge, so their OR cannot
  // glitch into the synchronizer (asserted in smp_sync_buf_chk).
  wire sbf_live_s;
  wire sbf_lock_s;
  wire sbf_run_s;
  wire sbf_missed_s;
  wire sbf_pulse_echo_s;
  wire sbf_ptr_lsb_s;

  smp_sync #(
      .WIDTH(6),
      .RESET_VALUE(6'b000000)
  ) u_status_sync (
      .clk(clk_sys),
      .rst_n(rst_sys_n),
      .sync_d({
        lrx_live,
        lrx_locked,
        sbf_run_r || lrx_prbs_lock,
        sbf_missed_r,
        sbf_pulse_seen_r,
        sbf_wr_ptr_r[0]
      }),
      .sync_q({sbf_live_s, sbf_lock_s, sbf_run_s, sbf_missed_s, sbf_pulse_echo_s, sbf_ptr_lsb_s})
  );

  wire sbf_in_reset = !sbf_live_s;

  // A system reset clears the synchronizer, so RESET reads 1 until the first
  // sample of the link arrives. Only a sample taken after the release counts
  // as a link reset.
  wire sbf_reset_seen = sbf_in_reset && tim_status_valid;

  // PULSE ACKNOWLEDGE
  // The write side echoes the pulse it detected. A pulse without echo was
  // lost to a stopped clock, and the write side did not restart from it.
  reg  sbf_acked_r;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      sbf_acked_r <= 1'b0;
    end else if (sbf_issue) begin
      sbf_acked_r <= 1'b0;
    end else if (sbf_pulse_echo_s) begin
      sbf_acked_r <= 1'b1;
    end
  end

  // CLOCK WATCHDOG
  // Bit 0 of the write pointer toggles every crossing while the write side
  // runs, and the tick comes every second crossing. A tick interval without a
  // toggle means that the link clock or the write side has stopped. The
  // write side pauses while it restarts, so busy time counts as toggled.
  // Toggles are taken only after the status has been valid for a cycle,
  // because the synchronizer leaves reset with a pointer bit that may differ
  // from its reset value without any link clock edge.
  reg  sbf_live_d_r;
  reg  sbf_ptr_lsb_d_r;
  reg  sbf_toggled_r;
  reg  sbf_alive_r;
  wire sbf_ptr_toggle = sbf_live_s && sbf_live_d_r && (sbf_ptr_lsb_s != sbf_ptr_lsb_d_r);
  wire sbf_quiet = tim_tick && !sbf_toggled_r && !sbf_ptr_toggle;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      sbf_live_d_r <= 1'b0;
      sbf_ptr_lsb_d_r <= 1'b0;
      sbf_toggled_r <= 1'b0;
      sbf_alive_r <= 1'b0;
    end else begin
      sbf_live_d_r <= sbf_live_s;
      sbf_ptr_lsb_d_r <= sbf_ptr_lsb_s;

      if (sbf_busy) begin
        sbf_toggled_r <= 1'b1;
      end else if (tim_tick) begin
        sbf_toggled_r <= sbf_ptr_toggle;
      end else if (sbf_ptr_toggle) begin
        sbf_toggled_r <= 1'b1;
      end

      if (sbf_ptr_toggle) begin
        sbf_alive_r <= 1'b1;
      end else if (sbf_quiet) begin
        sbf_alive_r <= 1'b0;
      end
    end
  end

  // UP AND DOWN
  // Run, start-missed and the echo are judged once no alignment is busy. A
  // failure clears the issued pulse, so it is reported once. An issued link
  // whose pointer stays quiet goes down even if it never became alive, so a
  // clock that comes back later cannot bring back the old pointer sequence.
  // PRBS mode drops the link at once, without a down event. Up leaves out
  // the terms of the drop condition that its own terms rule out, so that the
  // busy and tick inputs reach the port through one gate tree.
  reg sbf_issued_r;
  wire sbf_running = sbf_run_s && !sbf_missed_s && sbf_acked_r;
  wire sbf_down = sbf_reset_seen || (sbf_quiet && (sbf_alive_r || sbf_issued_r)) ||
                  (sbf_issued_r && !sbf_busy && !sbf_running);
  wire sbf_drop = sbf_down || cfg_prbs;
  wire sbf_up_now = sbf_issued_r && sbf_running && sbf_alive_r && !sbf_busy && !sbf_in_reset &&
                    !sbf_quiet && !cfg_prbs;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      sbf_issued_r <= 1'b0;
    end else if (sbf_drop) begin
      sbf_issued_r <= 1'b0;
    end else if (sbf_issue) begin
      sbf_issued_r <= 1'b1;
    end
  end

  // SNAPSHOT AND CLEAR REQUESTS
  wire sbf_snap_ack_s;
  reg  sbf_snap_req_r;
  reg  sbf_clear_req_r;
  wire sbf_snap_pend = sbf_snap_req_r != sbf_snap_ack_s;

  smp_sync u_snap_ack_sync (
      .clk   (clk_sys),
      .rst_n (rst_sys_n),
      .sync_d(lrx_snap_ack),
      .sync_q(sbf_snap_ack_s)
  );

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      sbf_snap_req_r  <= 1'b0;
      sbf_clear_req_r <= 1'b0;
    end else begin
      if (reg_snap_req && !sbf_snap_pend) begin
        sbf_snap_req_r <= !sbf_snap_req_r;
      end
      if (reg_cnt_clr) begin
        sbf_clear_req_r <= !sbf_clear_req_r;
      end
    end
  end

  // OUTPUTS
  assign sbf_snap_req_t = sbf_snap_req_r;
  assign sbf_clear_req_t = sbf_clear_req_r;
  assign sbf_up = sbf_up_now;
  assign sbf_down_set = sbf_down;
  // A link that waits for ALIVE after its pulse does not ask again, and the
  // watchdog takes it down if ALIVE never comes.
  assign sbf_align_req = cfg_auto && !cfg_prbs && !sbf_issued_r && !sbf_in_reset && !sbf_busy &&
      sbf_lock_s;

  assign sbf_status[SMP_LNK_ST_RESET] = sbf_in_reset;
  assign sbf_status[SMP_LNK_ST_LOCK] = sbf_lock_s && !cfg_prbs;
  assign sbf_status[SMP_LNK_ST_RUN] = sbf_run_s && !cfg_prbs;
  assign sbf_status[SMP_LNK_ST_START_MISSED] = sbf_missed_s;
  assign sbf_status[SMP_LNK_ST_ALIGN_BUSY] = sbf_busy;
  assign sbf_status[SMP_LNK_ST_ALIVE] = sbf_alive_r;
  assign sbf_status[SMP_LNK_ST_ADMITTED] = 1'b0;
  assign sbf_status[SMP_LNK_ST_UP] = sbf_up_now;
  assign sbf_status[SMP_LNK_ST_SNAP_PEND] = sbf_snap_pend;
  assign sbf_prbs_lock = sbf_run_s && cfg_prbs;

endmodule
