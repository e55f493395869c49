// Rate counters: intervals, flush sequencer, counter banks and registers.
module smp_rate #(
    parameter integer NUM_BARREL = 32,
    parameter integer NUM_ENDCAP = 72,
    parameter integer CNT_W = 32
) (
    clk_sys,
    rst_sys_n,
    tim_run,
    tim_phase,
    tim_bc,
    cfg_bc_load,
    dec_slice_rec_q,
    dec_slice_rem_q,
    mlt_count_q,
    xch_used,
    rbus_addr,
    rbus_wdata,
    rbus_wmask,
    rbus_write,
    rbus_rate_req,
    rate_ack,
    rbus_rate_rdata,
    rbus_rate_refuse,
    rate_irq
);

  `include "smp_defs.vh"
  `include "smp_build.vh"
  `include "smp_regmap.vh"
  `include "smp_rate.vh"

  localparam integer NCNT = SMP_RATE_NCNT;
  localparam integer WORDS = SMP_RATE_WORDS;
  localparam integer WORD_W = SMP_RATE_WORD_W;
  localparam integer EXTRA = SMP_RATE_EXTRA_CNT;
  localparam integer ACC_MAX_W = SMP_RATE_ACC_MAX_W;
  localparam integer LANE_W = SMP_RATE_LANES * ACC_MAX_W;
  localparam integer SUM_W = ((CNT_W > ACC_MAX_W) ? CNT_W : ACC_MAX_W) + 1;
  localparam integer DRAIN_W = rate_bits(WORDS + 1);
  localparam integer FRESH_W = rate_bits(WORDS);
  localparam integer DRAIN_LAST = WORDS + 1;  // publish edge
  localparam integer WORD_LAST = WORDS - 1;
  localparam integer XINGS_WORD = (SMP_RATE_IX_XINGS < SMP_RATE_MAIN_CNT) ? SMP_RATE_IX_XINGS / 2 :
      SMP_RATE_IX_XINGS - SMP_RATE_MAIN_CNT;
  localparam integer XINGS_LANE = (SMP_RATE_IX_XINGS < SMP_RATE_MAIN_CNT) ? SMP_RATE_IX_XINGS % 2 : 2;
  localparam [15:0] REG_CFG = SMP_RATE_CFG - SMP_RATE_BASE;
  localparam [15:0] REG_CMD = SMP_RATE_CMD - SMP_RATE_BASE;
  localparam [15:0] REG_STATUS = SMP_RATE_STATUS - SMP_RATE_BASE;
  localparam [15:0] REG_XINGS = SMP_RATE_XINGS - SMP_RATE_BASE;
  localparam [15:0] REG_STICKY = SMP_RATE_STICKY - SMP_RATE_BASE;
  localparam [15:0] REG_CNT = SMP_RATE_CNT_BASE - SMP_RATE_BASE;
  localparam [9:0] CNT_FIRST = REG_CNT[SMP_RBUS_AW+1:2];
  localparam [9:0] CNT_LAST = CNT_FIRST + NCNT[9:0] - 10'd1;
  localparam integer MAIN_CNT = SMP_RATE_MAIN_CNT;
  localparam [15:0] ORBITS_RESET = SMP_RATE_CFG_RESET[SMP_RATE_CFG_ORBITS_LSB+:16];

  input clk_sys;
  input rst_sys_n;
  input tim_run;
  input [3:0] tim_phase;
  input [11:0] tim_bc;
  input [11:0] cfg_bc_load;
  input [SMP_KPS*SMP_REC_W-1:0] dec_slice_rec_q;  // slice k in cycle SMP_SLICE_START+1+k
  input [SMP_KPS-1:0] dec_slice_rem_q;  // removed bits, same timing as the records
  input [SMP_MULT_VEC_W-1:0] mlt_count_q;  // from cycle SMP_SLICE_START+5
  input [SMP_XCH_ENDS-1:0] xch_used;  // {upper, lower}, cycles 4 to 14
  input [9:0] rbus_addr;
  input [31:0] rbus_wdata;
  input [31:0] rbus_wmask;
  input rbus_write;
  input rbus_rate_req;
  output rate_ack;
  output [31:0] rbus_rate_rdata;
  output rbus_rate_refuse;
  output [1:0] rate_irq;  // {SKIPPED, READY}

  generate
    if (CNT_W > 32) begin : g_width_error
      $error("smp_rate: CNT_W above 32 does not fit a register read");
    end
  endgenerate

  // CONFIGURATION
  reg rate_en_q;
  reg rate_hold_q;
  reg [6:0] rate_link_cfg_q;
  reg [15:0] rate_orbits_cfg_q;

  wire [31:0] rate_cfg_word = {
    rate_orbits_cfg_q, 1'b0, rate_link_cfg_q, 6'd0, rate_hold_q, rate_en_q
  };
  wire [31:0] rate_cfg_new = (rate_cfg_word & ~rbus_wmask) | (rbus_wdata & rbus_wmask);
  wire [6:0] rate_link_new = rate_cfg_new[SMP_RATE_CFG_LINK_LSB+:7];

  // BUS DECODE
  // Register addresses ack in the first access cycle. A counter read issues
  // its bank read there and acks one cycle later.
  reg rate_rd_wait_q;

  wire rate_sel_cnt = rbus_addr >= CNT_FIRST;
  wire rate_sel_cfg = rbus_addr == REG_CFG[SMP_RBUS_AW+1:2];
  wire rate_sel_cmd = rbus_addr == REG_CMD[SMP_RBUS_AW+1:2];
  wire rate_sel_sticky = rbus_addr == REG_STICKY[SMP_RBUS_AW+1:2];
  wire rate_refuse = rbus_write && rate_sel_cfg && (rate_link_new >= SMP_NL[6:0]);

  assign rate_ack = rbus_rate_req && (!rate_sel_cnt || rbus_write || rate_rd_wait_q);
  assign rbus_rate_refuse = rate_refuse;

  wire rate_wr = rbus_rate_req && rbus_write && !rate_sel_cnt && !rate_refuse;
  wire rate_wr_cfg = rate_wr && rate_sel_cfg;
  wire rate_wr_snap = rate_wr && rate_sel_cmd && rbus_wdata[SMP_RATE_CMD_SNAP] &&
      rbus_wmask[SMP_RATE_CMD_SNAP];
  wire rate_clr_ready = rate_wr && rate_sel_sticky && rbus_wdata[SMP_RATE_STICKY_READY] &&
      rbus_wmask[SMP_RATE_STICKY_READY];
  wire rate_clr_skipped = rate_wr && rate_sel_sticky && rbus_wdata[SMP_RATE_STICKY_SKIPPED] &&
      rbus_wmask[SMP_RATE_STICKY_SKIPPED];

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      rate_en_q <= SMP_RATE_CFG_RESET[SMP_RATE_CFG_EN];
      rate_hold_q <= SMP_RATE_CFG_RESET[SMP_RATE_CFG_HOLD];
      rate_link_cfg_q <= SMP_RATE_CFG_RESET[SMP_RATE_CFG_LINK_LSB+:7];
      rate_orbits_cfg_q <= ORBITS_RESET;
    end else if (rate_wr_cfg) begin
      rate_en_q <= rate_cfg_new[SMP_RATE_CFG_EN];
      rate_hold_q <= rate_cfg_new[SMP_RATE_CFG_HOLD];
      rate_link_cfg_q <= rate_link_new;
      rate_orbits_cfg_q <= rate_cfg_new[SMP_RATE_CFG_ORBITS_LSB+:16];
    end
  end

  // INTERVALS
  // Every decision about a crossing is taken in its cycle 0.
  reg rate_active_q;
  reg rate_set_q;  // accumulator set and bank of the running interval
  reg rate_snap_pend_q;
  reg [15:0] rate_orbits_q;  // ORBITS and LINK of the running interval
  reg [6:0] rate_link_q;
  reg [15:0] rate_orbit_cnt_q;  // taken boundaries since the start
  reg rate_drain_q;
  reg [DRAIN_W-1:0] rate_drain_cnt_q;  // cycles since the ending boundary
  reg [FRESH_W-1:0] rate_fresh_q;  // flushes into the bank since it became the running bank
  reg [WORD_W-1:0] rate_ptr_q;
  reg [15:0] rate_seq_q;
  reg rate_snap_valid_q;
  reg rate_ready_q;
  reg rate_skipped_q;

  wire rate_xing0 = tim_run && (tim_phase == 4'd0);
  wire rate_boundary = rate_xing0 && (tim_bc == cfg_bc_load);
  wire rate_drop = rate_xing0 && !rate_en_q && rate_active_q;
  wire rate_skip = rate_boundary && rate_en_q && rate_drain_q;
  wire rate_taken = rate_boundary && rate_en_q && !rate_drain_q;
  wire rate_start = rate_taken && !rate_active_q;
  wire [16:0] rate_orbit_inc = {1'b0, rate_orbit_cnt_q} + 17'd1;
  wire [15:0] rate_orbit_next = rate_orbit_inc[16] ? 16'hffff : rate_orbit_inc[15:0];
  wire rate_reached = (rate_orbits_q != 16'd0) && (rate_orbit_next >= rate_orbits_q);
  wire rate_end = rate_taken && rate_active_q && (rate_snap_pend_q || rate_reached) && !rate_hold_q;
  wire rate_publish = rate_drain_q && (rate_drain_cnt_q == DRAIN_LAST[DRAIN_W-1:0]);

  // FLUSH SEQUENCER
  // One word per cycle, round robin. The drain pass is the flush of cycle 0
  // of the ending boundary and the next WORDS - 1. The snapshot bank is never
  // the bank being flushed.
  wire rate_flush = rate_drain_q ? (rate_drain_cnt_q < WORDS[DRAIN_W-1:0]) : rate_active_q;
  wire rate_flush_set = rate_drain_q ? !rate_set_q : rate_set_q;
  wire rate_flush_write = rate_fresh_q != WORDS[FRESH_W-1:0];  // first pass writes
  wire rate_snap_bank = rate_drain_q ? rate_set_q : !rate_set_q;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      rate_active_q <= 1'b0;
      rate_set_q <= 1'b0;
      rate_snap_pend_q <= 1'b0;
      rate_orbits_q <= 16'd0;
      rate_link_q <= 7'd0;
      rate_orbit_cnt_q <= 16'd0;
      rate_drain_q <= 1'b0;
      rate_drain_cnt_q <= {DRAIN_W{1'b0}};
      rate_fresh_q <= {FRESH_W{1'b0}};
      rate_ptr_q <= {WORD_W{1'b0}};
      rate_seq_q <= 16'd0;
      rate_snap_valid_q <= 1'b0;
      rate_ready_q <= 1'b0;
      rate_skipped_q <= 1'b0;
    end else begin
      if (rate_drop) rate_active_q <= 1'b0;
      else if (rate_start) rate_active_q <= 1'b1;
      if (rate_end) rate_set_q <= !rate_set_q;

      if (rate_wr_snap && rate_en_q) rate_snap_pend_q <= 1'b1;
      else if (rate_end || (rate_xing0 && !rate_en_q)) rate_snap_pend_q <= 1'b0;

      if (rate_start || rate_end) begin
        rate_orbits_q <= rate_orbits_cfg_q;
        rate_link_q <= rate_link_cfg_q;
        rate_orbit_cnt_q <= 16'd0;
      end else if (rate_taken) begin
        rate_orbit_cnt_q <= rate_orbit_next;
      end

      if (rate_end) begin
        rate_drain_q <= 1'b1;
        rate_drain_cnt_q <= {{(DRAIN_W - 1) {1'b0}}, 1'b1};
      end else if (rate_publish) begin
        rate_drain_q <= 1'b0;
      end else if (rate_drain_q) begin
        rate_drain_cnt_q <= rate_drain_cnt_q + {{(DRAIN_W - 1) {1'b0}}, 1'b1};
      end

      if (rate_start || rate_publish) rate_fresh_q <= {FRESH_W{1'b0}};
      else if (rate_flush && rate_flush_write)
        rate_fresh_q <= rate_fresh_q + {{(FRESH_W - 1) {1'b0}}, 1'b1};

      if (rate_flush) begin
        rate_ptr_q <= (rate_ptr_q == WORD_LAST[WORD_W-1:0]) ? {WORD_W{1'b0}} :
            rate_ptr_q + {{(WORD_W - 1) {1'b0}}, 1'b1};
      end

      if (rate_publish) begin
        rate_seq_q <= rate_seq_q + 16'd1;
        rate_snap_valid_q <= 1'b1;
      end
      rate_ready_q   <= (rate_ready_q && !rate_clr_ready) || rate_publish;
      rate_skipped_q <= (rate_skipped_q && !rate_clr_skipped) || rate_skip;
    end
  end

  // ACCUMULATORS
  wire [LANE_W-1:0] acc_take_q;

  smp_rate_acc #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP)
  ) u_acc (
      .clk_sys        (clk_sys),
      .rst_sys_n      (rst_sys_n),
      .tim_run        (tim_run),
      .tim_phase      (tim_phase),
      .rate_count_q   (rate_active_q),
      .rate_set_q     (rate_set_q),
      .rate_link_q    (rate_link_q),
      .rate_acc_clear (rate_start),
      .dec_slice_rec_q(dec_slice_rec_q),
      .dec_slice_rem_q(dec_slice_rem_q),
      .mlt_count_q    (mlt_count_q),
      .xch_used       (xch_used),
      .rate_take      (rate_flush),
      .rate_take_set  (rate_flush_set),
      .rate_take_word (rate_ptr_q),
      .acc_take_q     (acc_take_q)
  );

  // FLUSH PIPELINE
  // Cycle 1 issues the bank read and takes the accumulators, cycle 2 adds the
  // macro read data, cycle 3 writes. A word is written two cycles after the
  // next word is read, so a bank never reads the address it writes.
  reg rate_add_v_q;
  reg rate_add_set_q;
  reg rate_add_write_q;
  reg [WORD_W-1:0] rate_add_word_q;
  reg rate_wr_v_q;
  reg rate_wr_set_q;
  reg [WORD_W-1:0] rate_wr_word_q;
  reg [3*CNT_W-1:0] rate_wr_sum_q;
  reg [CNT_W-1:0] rate_xings_hold_q;
  reg [3*CNT_W-1:0] rate_add_sum;
  wire [3*CNT_W-1:0] rate_bank_rdata[0:1];
  integer lane;
  reg [SUM_W-1:0] rate_lane_sum;

  always @(*) begin
    for (lane = 0; lane < 3; lane = lane + 1) begin
      rate_lane_sum = {{(SUM_W - ACC_MAX_W) {1'b0}}, acc_take_q[ACC_MAX_W*lane+:ACC_MAX_W]};
      if (!rate_add_write_q) begin
        rate_lane_sum = rate_lane_sum + {
          {(SUM_W - CNT_W) {1'b0}}, rate_bank_rdata[rate_add_set_q][CNT_W*lane+:CNT_W]
        };
      end
      if (|rate_lane_sum[SUM_W-1:CNT_W]) rate_add_sum[CNT_W*lane+:CNT_W] = {CNT_W{1'b1}};
      else rate_add_sum[CNT_W*lane+:CNT_W] = rate_lane_sum[CNT_W-1:0];
    end
  end

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      rate_add_v_q <= 1'b0;
      rate_wr_v_q  <= 1'b0;
    end else begin
      rate_add_v_q <= rate_flush;
      rate_wr_v_q  <= rate_add_v_q;
    end
  end

  always @(posedge clk_sys) begin
    rate_add_set_q <= rate_flush_set;
    rate_add_write_q <= rate_flush_write;
    rate_add_word_q <= rate_ptr_q;
    rate_wr_set_q <= rate_add_set_q;
    rate_wr_word_q <= rate_add_word_q;
    rate_wr_sum_q <= rate_add_sum;
    if (rate_add_v_q && (rate_add_word_q == XINGS_WORD[WORD_W-1:0]))
      rate_xings_hold_q <= rate_add_sum[CNT_W*XINGS_LANE+:CNT_W];
  end

  // SOFTWARE READ
  wire [9:0] rate_cnt_index = rbus_addr - CNT_FIRST;
  wire rate_cnt_main = rate_cnt_index < MAIN_CNT[9:0];
  wire [WORD_W-1:0] rate_cnt_word = rate_cnt_main ? rate_cnt_index[WORD_W:1] :
      rate_cnt_index[WORD_W-1:0] - MAIN_CNT[WORD_W-1:0];
  wire [1:0] rate_cnt_lane = rate_cnt_main ? {1'b0, rate_cnt_index[0]} : 2'd2;
  wire rate_sw_issue = rbus_rate_req && !rbus_write && rate_sel_cnt && !rate_rd_wait_q;
  reg rate_sw_bank_q;
  reg rate_sw_ok_q;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      rate_rd_wait_q <= 1'b0;
      rate_sw_bank_q <= 1'b0;
      rate_sw_ok_q   <= 1'b0;
    end else begin
      rate_rd_wait_q <= rate_sw_issue;
      if (rate_sw_issue) begin
        rate_sw_bank_q <= rate_snap_bank;
        rate_sw_ok_q   <= rate_snap_valid_q && (rbus_addr <= CNT_LAST);
      end
    end
  end

  // COUNTER BANKS
  genvar bank;

  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire snap = rate_snap_bank == bank;
      wire ren = snap ? rate_sw_issue : (rate_flush && !rate_flush_write && (rate_flush_set == bank));
      wire [WORD_W-1:0] raddr = snap ? rate_cnt_word : rate_ptr_q;
      wire wen = rate_wr_v_q && (rate_wr_set_q == bank);

      smp_ram_2p #(
          .DEPTH(WORDS),
          .WIDTH(2 * CNT_W),
          .AW   (WORD_W)
      ) u_main (
          .clk  (clk_sys),
          .ren  (ren),
          .raddr(raddr),
          .rdata(rate_bank_rdata[bank][2*CNT_W-1:0]),
          .wen  (wen),
          .waddr(rate_wr_word_q),
          .wdata(rate_wr_sum_q[2*CNT_W-1:0]),
          .wmask({(2 * CNT_W) {1'b1}})
      );

      if (EXTRA > 0) begin : g_extra
        smp_ram_2p #(
            .DEPTH(EXTRA),
            .WIDTH(CNT_W),
            .AW   (WORD_W)
        ) u_extra (
            .clk  (clk_sys),
            .ren  (ren),
            .raddr(raddr),
            .rdata(rate_bank_rdata[bank][3*CNT_W-1:2*CNT_W]),
            .wen  (wen && (rate_wr_word_q < EXTRA[WORD_W-1:0])),
            .waddr(rate_wr_word_q),
            .wdata(rate_wr_sum_q[3*CNT_W-1:2*CNT_W]),
            .wmask({CNT_W{1'b1}})
        );
      end else begin : g_no_extra
        assign rate_bank_rdata[bank][3*CNT_W-1:2*CNT_W] = {CNT_W{1'b0}};
      end
    end
  endgenerate

  // READ DATA
  reg [31:0] rate_reg_rdata;
  reg [31:0] rate_cnt_rdata;
  reg [31:0] rate_xings_q;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      rate_xings_q <= 32'd0;
    end else if (rate_publish) begin
      rate_xings_q <= 32'd0;
      rate_xings_q[CNT_W-1:0] <= rate_xings_hold_q;
    end
  end

  always @(*) begin
    rate_cnt_rdata = 32'd0;
    if (rate_sw_ok_q)
      rate_cnt_rdata[CNT_W-1:0] = rate_bank_rdata[rate_sw_bank_q][CNT_W*rate_cnt_lane+:CNT_W];

    case (rbus_addr)
      REG_CFG[SMP_RBUS_AW+1:2]: rate_reg_rdata = rate_cfg_word;
      REG_STATUS[SMP_RBUS_AW+1:2]: begin
        rate_reg_rdata = {16'd0, rate_seq_q};
        rate_reg_rdata[SMP_RATE_STATUS_ACTIVE] = rate_active_q;
        rate_reg_rdata[SMP_RATE_STATUS_DRAIN] = rate_drain_q;
        rate_reg_rdata[SMP_RATE_STATUS_SNAP_PEND] = rate_snap_pend_q;
      end
      REG_XINGS[SMP_RBUS_AW+1:2]: rate_reg_rdata = rate_xings_q;
      REG_STICKY[SMP_RBUS_AW+1:2]: rate_reg_rdata = {30'd0, rate_skipped_q, rate_ready_q};
      default: rate_reg_rdata = 32'd0;
    endcase
  end

  assign rbus_rate_rdata = rate_sel_cnt ? rate_cnt_rdata : rate_reg_rdata;
  assign rate_irq = {rate_skipped_q, rate_ready_q};

endmodule
