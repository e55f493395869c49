// Proof harness of smp_sync_buf: no write reaches the slot being read in cycles 0 to 4, for any offset in the usable window.
module smp_sync_buf_fv #(
    parameter NUM_CAND = 2
) ();

  // TIME BASE
  // One global step is 1/88 of a crossing: eleven steps per link word and
  // eight per system cycle. The phase of the link clock is free.
  (* gclk *) wire formal_clk;

  reg [2:0] sys_sub = 3'd0;
  (* anyconst *) reg [3:0] lnk_start;
  reg [3:0] lnk_sub = 4'd0;
  reg lnk_sub_valid = 1'b0;

  wire [3:0] lnk_now = lnk_sub_valid ? lnk_sub : lnk_start;
  wire [3:0] lnk_next = (lnk_now == 4'd10) ? 4'd0 : lnk_now + 4'd1;

  always @(posedge formal_clk) begin
    sys_sub <= sys_sub + 3'd1;
    lnk_sub <= lnk_next;
    lnk_sub_valid <= 1'b1;
  end

  wire clk_sys = sys_sub < 3'd4;
  wire lnk_clk = lnk_now < 4'd5;
  wire lnk_rise_next = lnk_next == 4'd0;

  always @* assume (lnk_start <= 4'd10);

  // RESETS
  // Both domains are in reset for the first 12 steps.
  reg [3:0] rst_count = 4'd0;

  always @(posedge formal_clk) begin
    if (rst_count != 4'd15) rst_count <= rst_count + 4'd1;
  end

  wire rst_n = rst_count >= 4'd12;

  // CONFIGURATION
  // n is the number of crossings from the pulse to the read of slot 0. The
  // usable window follows from the bin arithmetic: the frame in slot 0 has
  // its end-of-frame word written at E + (11 + d + j) word periods, with E
  // within one word after the pulse and j from 2 to 4. The slot is read
  // from the strobe to the end of cycle 4, 40/11 word periods later.
  (* anyconst *) reg [2:0] delay;
  (* anyconst *) reg [3:0] n_read;
  (* anyconst *) reg meta;  // first pulse sample resolves low

  wire [3:0] n_min = (delay == 3'd0) ? 4'd2 : 4'd3;
  wire [11:0] n_max_num = 12'd11 * (12'd76 + {9'd0, delay} - NUM_CAND) - 12'd40;
  wire [11:0] n_max_full = n_max_num / 12'd88;
  wire [3:0] n_max = n_max_full[3:0];
  wire [3:0] offset_full = 4'd8 - n_read;
  wire [2:0] offset = offset_full[2:0];

  always @* assume (n_read >= n_min && n_read <= n_max);

  // TIMING UNIT
  // The pulse is requested in the first crossing after the reset, so the
  // pulse crossing is crossing 1. The crossing count stops at 15.
  reg [3:0] phase;
  reg [3:0] xing;
  reg pulse;

  always @(posedge clk_sys or negedge rst_n) begin
    if (!rst_n) begin
      phase <= 4'd0;
      xing  <= 4'd0;
      pulse <= 1'b0;
    end else begin
      phase <= (phase == 4'd10) ? 4'd0 : phase + 4'd1;
      if (phase == 4'd10 && xing != 4'd15) xing <= xing + 4'd1;
      if (phase == 4'd10 && xing == 4'd0) pulse <= 1'b1;
      else if (phase == 4'd3) pulse <= 1'b0;
    end
  end

  wire tim_last = phase == 4'd10;
  wire tim_align_start = tim_last && xing == 4'd0;

  // RECEIVER
  // A locked link with its end-of-frame word at a free position.
  localparam [2:0] EOF_POS = NUM_CAND + 1;
  (* anyconst *) reg [2:0] pos_start;
  reg [2:0] pos = 3'd0;
  reg pos_valid = 1'b0;

  wire [2:0] pos_now = pos_valid ? pos : pos_start;
  wire eof_now = pos_now == EOF_POS;
  wire [NUM_CAND:0] field_en;

  always @(posedge lnk_clk) begin
    pos <= pos_now + 3'd1;
    pos_valid <= 1'b1;
  end

  genvar k;
  generate
    for (k = 0; k <= NUM_CAND; k = k + 1) begin : g_field
      localparam [2:0] FIELD_POS = k;
      assign field_en[k] = pos_now == FIELD_POS;
    end
  endgenerate

  // ARMING POSITION
  // The harness finds E from its own sample of the pulse, counts link edges
  // from it and takes j from the first end-of-frame word at E + 2 + d + j.
  reg seen;
  reg [4:0] since_e;
  reg arm_known;
  reg [4:0] arm_pos;

  always @(posedge lnk_clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= 1'b0;
      since_e <= 5'd0;
      arm_known <= 1'b0;
      arm_pos <= 5'd0;
    end else begin
      if (!seen && pulse) seen <= 1'b1;
      if (seen && since_e != 5'd31) since_e <= since_e + 5'd1;
      if (seen && !arm_known && eof_now && since_e >= 5'd2 + {2'd0, delay}) begin
        arm_known <= 1'b1;
        arm_pos   <= since_e - 5'd2 - {2'd0, delay};
      end
    end
  end

  // Calibration leaves j = 3, and a PHY reset moves it by one either way.
  always @* assume (!arm_known || (arm_pos >= 5'd2 && arm_pos <= 5'd4));

  // A metastable first sample hides the pulse from the design at E.
  wire pulse_to_design = pulse && !(meta && !seen);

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
      .lrx_eof_pos    (eof_now),
      .lrx_eof_ok     (eof_now),
      .lrx_field_en   (field_en),
      .lrx_frame_err  (1'b0),
      .lrx_snap_ack   (1'b0),
      .cfg_wr_delay   (delay),
      .clk_sys        (clk_sys),
      .rst_sys_n      (rst_n),
      .tim_last       (tim_last),
      .tim_tick     (1'b0),
      .tim_align_pulse(pulse_to_design),
      .tim_align_start(tim_align_start),
      .tim_align_pend (1'b0),
      .cfg_rd_offset  (offset),
      .cfg_auto       (1'b0),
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
      .sbf_align_req  (sbf_align_req)
  );

  wire [2:0] wr_addr = sbf_rd_cand[2:0];
  wire wr_any = sbf_rd_cand[3];
  wire [2:0] rd_addr = sbf_rd_cand[6:4];

  // PROPERTY
  // Values are those before the next global step. A link edge at that step
  // writes the slot when any write enable is set. The read of a crossing
  // lasts from its strobe edge to the edge that ends cycle 4. A write at the
  // strobe edge itself is allowed, one at the edge that ends cycle 4 is not.
  wire write_next = lnk_rise_next && wr_any;
  wire in_read = xing != 4'd0 && phase <= 4'd4;

  always @* begin
    if (rst_n) assert (!(write_next && wr_addr == rd_addr && in_read));
  end

  // PERIOD
  // From crossing 4 on the write side has started, whatever the window
  // position. Both pointers then advance once per crossing, so the distance
  // of the pointers at each strobe is the same in every later crossing. The
  // checked depth reaches the first read of slot 0 for every offset and the
  // crossings after it, which stand for all later ones.
  reg [2:0] dist_prev;
  reg dist_valid;
  wire [2:0] dist_now = wr_addr - rd_addr;
  wire dist_sample = tim_last && xing >= 4'd4;

  always @(posedge clk_sys or negedge rst_n) begin
    if (!rst_n) begin
      dist_prev  <= 3'd0;
      dist_valid <= 1'b0;
    end else if (dist_sample) begin
      dist_prev  <= dist_now;
      dist_valid <= 1'b1;
    end
  end

  // Compared in the last step before the edge that takes the sample.
  always @* begin
    if (rst_n) assert (!(dist_sample && sys_sub == 3'd7 && dist_valid && dist_now != dist_prev));
  end

  // REACHABILITY
  // The assumptions leave both ends of the arming positions, the metastable
  // sample and the oldest offset of the largest delay open.
  reg wrote = 1'b0;

  always @(posedge lnk_clk) begin
    if (wr_any) wrote <= 1'b1;
  end

  always @* begin
    if (rst_n) begin
      cover (wrote && arm_pos == 5'd2 && meta);
      cover (wrote && arm_pos == 5'd4 && !meta);
      cover (wrote && n_read == n_max && delay == 3'd7);
    end
  end

endmodule
