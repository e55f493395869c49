// Link receiver: input register, frame lock, frame error bit, event counters and PRBS checker.
module smp_link_rx #(
    parameter integer NUM_CAND = 2
) (
    input lnk_clk,
    input lnk_rst_n,
    input rst_sys_n,
    input [15:0] lnk_data,
    input [1:0] lnk_charisk,
    input [1:0] lnk_code_err,
    input [1:0] lnk_disp_err,
    input [3:0] cfg_lock_loss,
    input cfg_prbs,
    input cfg_prbs15,
    input sbf_snap_req_t,
    input sbf_clear_req_t,
    output lrx_rst_n,
    output lrx_live,
    output [15:0] lrx_word,
    output lrx_locked,
    output lrx_prbs_lock,
    output lrx_eof_pos,
    output lrx_eof_ok,
    output [NUM_CAND:0] lrx_field_en,
    output lrx_frame_err,
    output lrx_snap_ack,
    output [15:0] lrx_count_hold
);

  `include "smp_defs.vh"

  localparam integer FIRST_DATA_POS = SMP_WORDS_PER_FRAME - 1 - NUM_CAND;
  localparam integer FLAGS_POS_INT = SMP_WORDS_PER_FRAME - 1;
  localparam [2:0] FIRST_DATA = FIRST_DATA_POS[2:0];
  localparam [2:0] FLAGS_POS = FLAGS_POS_INT[2:0];
  localparam [7:0] COUNT_MAX = 8'hFF;

  // RESETS
  wire rst_n;
  wire xing_rst_n;

  smp_rst_sync u_rst_sync (
      .clk      (lnk_clk),
      .rst_n_in (lnk_rst_n),
      .rst_n_out(rst_n)
  );

  // The snapshot and clear crossings are reset with the system domain only,
  // so that a request pending across a link reset is still seen after it.
  smp_rst_sync u_xing_rst_sync (
      .clk      (lnk_clk),
      .rst_n_in (rst_sys_n),
      .rst_n_out(xing_rst_n)
  );

  // INPUT REGISTER
  reg [15:0] lrx_word_r;
  reg [1:0] lrx_charisk_r;
  reg lrx_code_err_r;  // code or disparity error on either byte
  wire [15:0] lrx_word_next;

  always @(posedge lnk_clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_word_r <= 16'h0000;
      lrx_charisk_r <= 2'b00;
      lrx_code_err_r <= 1'b0;
    end else begin
      lrx_word_r <= lrx_word_next;
      lrx_charisk_r <= lnk_charisk;
      lrx_code_err_r <= |{lnk_code_err, lnk_disp_err};
    end
  end

  // WORD POSITION
  // Position 0 is the locked end-of-frame position.
  reg  [2:0] lrx_pos_r;
  wire       lrx_new_pos;
  always @(posedge lnk_clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_pos_r <= 3'd0;
    end else if (lrx_new_pos) begin
      lrx_pos_r <= 3'd1;
    end else begin
      lrx_pos_r <= lrx_pos_r + 3'd1;
    end
  end

  wire lrx_at_eof = (lrx_pos_r == 3'd0);
  wire lrx_at_data = (lrx_pos_r >= FIRST_DATA);
  wire lrx_at_pad = !lrx_at_eof && !lrx_at_data;

  // WORD CHECKS
  wire lrx_is_eof = lrx_charisk_r[0] && (lrx_word_r[7:0] == SMP_K29_7);
  wire lrx_is_pad = (lrx_charisk_r == SMP_PAD_CHARISK) && (lrx_word_r == SMP_PAD_WORD);
  wire lrx_word_fault = lrx_code_err_r || (lrx_at_eof ? !lrx_is_eof : lrx_is_eof) ||
      (lrx_at_data && (lrx_charisk_r != 2'b00)) || (lrx_at_pad && !lrx_is_pad);

  // FRAME PERIOD
  // Both flags restart after the end-of-frame position.
  reg lrx_fault_r;  // any fault so far in the period
  reg lrx_misplaced_r;  // K29.7 off the locked position so far in the period
  always @(posedge lnk_clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_fault_r <= 1'b0;
      lrx_misplaced_r <= 1'b0;
    end else if (lrx_at_eof) begin
      lrx_fault_r <= 1'b0;
      lrx_misplaced_r <= 1'b0;
    end else begin
      lrx_fault_r <= lrx_fault_r || lrx_word_fault;
      lrx_misplaced_r <= lrx_misplaced_r || lrx_is_eof;
    end
  end

  wire lrx_period_err = lrx_fault_r || lrx_word_fault;
  wire lrx_eof_bad = !lrx_is_eof || lrx_misplaced_r;

  // PRBS MODE
  // The link changes mode one cycle after the synchronizer output. That
  // cycle restarts lock and clears the counters, and its word is not checked.
  // A locked receiver drops its lock first and changes mode one cycle later.
  // The lock flag and the mode reach the status synchronizer through gates,
  // so the two must never change at one edge.
  wire lrx_prbs_s;
  reg  lrx_prbs_r;
  reg  lrx_locked_r;  // frame or PRBS lock, by mode

  smp_sync u_prbs_sync (
      .clk   (lnk_clk),
      .rst_n (rst_n),
      .sync_d(cfg_prbs),
      .sync_q(lrx_prbs_s)
  );

  always @(posedge lnk_clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_prbs_r <= 1'b0;
    end else if (!lrx_locked_r) begin
      lrx_prbs_r <= lrx_prbs_s;
    end
  end

  wire lrx_mode_change = lrx_prbs_s != lrx_prbs_r;

  // PRBS CHECK
  // Entry i of the table is the set of history bits whose XOR is predicted
  // bit i, for b[n] = b[n-far] ^ b[n-near] over 16-bit words. Each set has
  // at most four bits, so the prediction is flat for both patterns.
  function [255:0] prbs_table;
    input integer far;
    input integer near;
    integer i;
    reg [15:0] taps;
    begin
      prbs_table = 256'd0;
      for (i = 0; i < 16; i = i + 1) begin
        if (i >= far) taps = prbs_table[16*(i-far)+:16];
        else taps = 16'd1 << (16 + i - far);
        if (i >= near) taps = taps ^ prbs_table[16*(i-near)+:16];
        else taps = taps ^ (16'd1 << (16 + i - near));
        prbs_table[16*i+:16] = taps;
      end
    end
  endfunction

  localparam [255:0] PRBS7_TABLE = prbs_table(7, 6);
  localparam [255:0] PRBS15_TABLE = prbs_table(15, 14);

  wire [15:0] lrx_pred7;
  wire [15:0] lrx_pred15;

  genvar b;
  generate
    for (b = 0; b < 16; b = b + 1) begin : g_pred
      assign lrx_pred7[b]  = ^(lrx_word_r & PRBS7_TABLE[16*b+:16]);
      assign lrx_pred15[b] = ^(lrx_word_r & PRBS15_TABLE[16*b+:16]);
    end
  endgenerate

  wire [15:0] lrx_pred = cfg_prbs15 ? lrx_pred15 : lrx_pred7;
  wire lrx_zero_state = cfg_prbs15 ? (lrx_word_r[15:1] == 15'd0) : (lrx_word_r[15:9] == 7'd0);
  wire lrx_prbs_err = (lnk_data != lrx_pred) || (lnk_charisk != 2'b00) ||
      (lnk_code_err != 2'b00) || (lnk_disp_err != 2'b00) || lrx_zero_state;

  // LOCK
  // Frame lock and PRBS lock share the lock flag and the run count. For
  // frames the count holds the K29.7 seen in a row at the candidate position
  // while unlocked and the bad frame periods in a row while locked. For PRBS
  // it holds the matching words in a row while unlocked and the errored
  // words in a row while locked.
  localparam [3:0] PRBS_LOCK_LAST = 4'd7;  // eighth matching word locks
  reg [3:0] lrx_count_r;
  wire [4:0] lrx_loss_next = {1'b0, lrx_count_r} + 5'd1;
  wire lrx_frame_locked = lrx_locked_r && !lrx_prbs_r;
  wire lrx_gen = lrx_locked_r && lrx_prbs_r;  // history runs as generator

  assign lrx_new_pos   = !lrx_prbs_r && !lrx_locked_r && !lrx_at_eof && lrx_is_eof;
  assign lrx_word_next = lrx_gen ? lrx_pred : lnk_data;

  always @(posedge lnk_clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_locked_r <= 1'b0;
      lrx_count_r  <= 4'd0;
    end else if (lrx_mode_change) begin
      lrx_locked_r <= 1'b0;
      lrx_count_r  <= 4'd0;
    end else if (lrx_prbs_r) begin
      if (!lrx_locked_r) begin
        if (lrx_prbs_err) begin
          lrx_count_r <= 4'd0;
        end else if (lrx_count_r == PRBS_LOCK_LAST) begin
          lrx_locked_r <= 1'b1;
          lrx_count_r  <= 4'd0;
        end else begin
          lrx_count_r <= lrx_count_r + 4'd1;
        end
      end else if (!lrx_prbs_err) begin
        lrx_count_r <= 4'd0;
      end else if (lrx_loss_next >= {1'b0, cfg_lock_loss}) begin
        lrx_locked_r <= 1'b0;
        lrx_count_r  <= 4'd0;
      end else begin
        lrx_count_r <= lrx_loss_next[3:0];
      end
    end else if (!lrx_locked_r) begin
      if (lrx_at_eof) begin
        if (!lrx_is_eof) begin
          lrx_count_r <= 4'd0;
        end else if (lrx_count_r == 4'd3) begin
          lrx_locked_r <= 1'b1;
          lrx_count_r  <= 4'd0;
        end else begin
          lrx_count_r <= lrx_count_r + 4'd1;
        end
      end else if (lrx_is_eof) begin
        lrx_count_r <= 4'd1;
      end
    end else if (lrx_at_eof) begin
      if (!lrx_eof_bad) begin
        lrx_count_r <= 4'd0;
      end else if (lrx_loss_next >= {1'b0, cfg_lock_loss}) begin
        lrx_locked_r <= 1'b0;
        lrx_count_r  <= 4'd0;
      end else begin
        lrx_count_r <= lrx_loss_next[3:0];
      end
    end
  end

  // FIELD POSITIONS
  genvar k;
  generate
    for (k = 0; k < NUM_CAND; k = k + 1) begin : g_cand_en
      localparam integer CAND_POS_INT = FIRST_DATA_POS + k;
      localparam [2:0] CAND_POS = CAND_POS_INT[2:0];
      assign lrx_field_en[k] = lrx_frame_locked && (lrx_pos_r == CAND_POS);
    end
  endgenerate

  assign lrx_field_en[NUM_CAND] = lrx_frame_locked && (lrx_pos_r == FLAGS_POS);

  // EVENT COUNTERS
  // In PRBS mode the two counters are one saturating count of errored words,
  // frame count in the upper byte. Every word checked while unlocked counts.
  reg [7:0] lrx_code_cnt_r;
  reg [7:0] lrx_frame_cnt_r;
  wire lrx_frame_event = lrx_frame_locked && lrx_at_eof && lrx_period_err;
  wire [15:0] lrx_prbs_cnt = {lrx_frame_cnt_r, lrx_code_cnt_r};
  wire [15:0] lrx_prbs_cnt_inc = lrx_prbs_cnt + 16'd1;
  wire lrx_prbs_event = lrx_prbs_r && (lrx_prbs_err || !lrx_locked_r);

  // Clear crossing
  wire lrx_clear_req_s;
  reg lrx_clear_seen_r;

  smp_sync u_clear_sync (
      .clk   (lnk_clk),
      .rst_n (xing_rst_n),
      .sync_d(sbf_clear_req_t),
      .sync_q(lrx_clear_req_s)
  );

  always @(posedge lnk_clk or negedge xing_rst_n) begin
    if (!xing_rst_n) begin
      lrx_clear_seen_r <= 1'b0;
    end else begin
      lrx_clear_seen_r <= lrx_clear_req_s;
    end
  end

  wire lrx_clear = (lrx_clear_req_s != lrx_clear_seen_r);

  always @(posedge lnk_clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_code_cnt_r  <= 8'd0;
      lrx_frame_cnt_r <= 8'd0;
    end else if (lrx_clear || lrx_mode_change) begin
      lrx_code_cnt_r  <= 8'd0;
      lrx_frame_cnt_r <= 8'd0;
    end else if (lrx_prbs_r) begin
      if (lrx_prbs_event && (lrx_prbs_cnt != 16'hFFFF)) begin
        {lrx_frame_cnt_r, lrx_code_cnt_r} <= lrx_prbs_cnt_inc;
      end
    end else begin
      if (lrx_code_err_r && (lrx_code_cnt_r != COUNT_MAX)) begin
        lrx_code_cnt_r <= lrx_code_cnt_r + 8'd1;
      end
      if (lrx_frame_event && (lrx_frame_cnt_r != COUNT_MAX)) begin
        lrx_frame_cnt_r <= lrx_frame_cnt_r + 8'd1;
      end
    end
  end

  // SNAPSHOT
  // The acknowledge follows the request only while the receiver is out of
  // reset, so a snapshot pending across a link reset takes the counters
  // after it. The same flag is the reset status seen by the system domain.
  wire lrx_snap_req_s;
  reg lrx_live_r;
  reg lrx_snap_ack_r;
  reg [15:0] lrx_hold_r;
  wire lrx_snap = lrx_live_r && (lrx_snap_req_s != lrx_snap_ack_r);

  always @(posedge lnk_clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_live_r <= 1'b0;
    end else begin
      lrx_live_r <= 1'b1;
    end
  end

  smp_sync u_snap_sync (
      .clk   (lnk_clk),
      .rst_n (xing_rst_n),
      .sync_d(sbf_snap_req_t),
      .sync_q(lrx_snap_req_s)
  );

  always @(posedge lnk_clk or negedge xing_rst_n) begin
    if (!xing_rst_n) begin
      lrx_snap_ack_r <= 1'b0;
    end else if (lrx_snap) begin
      lrx_snap_ack_r <= lrx_snap_req_s;
    end
  end

  // The hold register is read in the system domain without a synchronizer,
  // so only the system reset, which also holds the register file, clears it.
  // A link reset leaves the last snapshot in place.
  always @(posedge lnk_clk or negedge xing_rst_n) begin
    if (!xing_rst_n) begin
      lrx_hold_r <= 16'h0000;
    end else if (lrx_snap) begin
      lrx_hold_r <= {lrx_frame_cnt_r, lrx_code_cnt_r};
    end
  end

  // OUTPUTS
  assign lrx_rst_n = rst_n;
  assign lrx_live = lrx_live_r;
  assign lrx_word = lrx_word_r;
  assign lrx_locked = lrx_frame_locked;
  assign lrx_prbs_lock = lrx_gen;
  assign lrx_eof_pos = lrx_frame_locked && lrx_at_eof;
  assign lrx_eof_ok = lrx_frame_locked && lrx_at_eof && lrx_is_eof;
  assign lrx_frame_err = lrx_period_err;
  assign lrx_snap_ack = lrx_snap_ack_r;
  assign lrx_count_hold = lrx_hold_r;

endmodule
