// Level-1 pipeline, derandomizer, busy, error reports and AXI4-Stream readout.
module smp_l1 #(
    parameter integer NUM_BARREL = 8,
    parameter integer NUM_ENDCAP = 16,
    parameter integer XING_AW = 7  // pipeline depth of 2**XING_AW crossings
) (
    clk_sys,
    rst_sys_n,
    tim_run,
    tim_strobe,
    tim_last,
    tim_phase,
    tim_bc,
    tim_l1a,
    tim_ecr,
    cfg_orbit_len,
    cfg_trig_age,
    srt_top_rec_q,
    mlt_count_q,
    dec_used_q,
    xch_used,
    spy_playback,
    rbus_addr,
    rbus_wdata,
    rbus_wmask,
    rbus_l1_wr,
    rbus_l1_rdata,
    rbus_l1_refuse,
    l1_irq,
    ro_tdata,
    ro_tvalid,
    ro_tready,
    ro_tlast,
    busy
);

  `include "smp_defs.vh"
  `include "smp_build.vh"
  `include "smp_regmap.vh"

  localparam integer REC_W = SMP_REC_W;
  localparam integer PAIR_W = 2 * REC_W;
  localparam integer INFO_W = SMP_BCID_W + SMP_MULT_VEC_W + SMP_XCH_ENDS + 1;
  localparam integer PAIRS = SMP_NUM_OUT / 2;

  // MEMORY WORD
  // A record is two words. A 256-bit macro column holds 247 data bits and
  // their check bits. Word 0 takes as many pairs as fit beside the BCID,
  // multiplicities, exchange-used bits and playback bit, and word 1 the rest. The used-link
  // map follows the pairs of word 1 if they leave room for it, and the BCID
  // in word 0 otherwise. One column is enough when both words fit it this way.
  localparam integer COL_W = 256;
  localparam integer DATA_W = 247;
  localparam integer FIT_PAIRS0 = ((DATA_W - INFO_W) / PAIR_W > PAIRS) ? PAIRS :
      (DATA_W - INFO_W) / PAIR_W;
  localparam FIT_USED0 = PAIR_W * (PAIRS - FIT_PAIRS0) + SMP_NL > DATA_W;
  localparam integer FIT_WORD0_W = PAIR_W * FIT_PAIRS0 + INFO_W + (FIT_USED0 ? SMP_NL : 0);
  localparam integer FIT_WORD1_W = PAIR_W * (PAIRS - FIT_PAIRS0) + (FIT_USED0 ? 0 : SMP_NL);
  localparam integer MEM_W = ((FIT_WORD0_W <= DATA_W) && (FIT_WORD1_W <= DATA_W)) ? COL_W :
      2 * COL_W;
  localparam integer COLS = MEM_W / COL_W;
  localparam integer PAIRS0_FIT = (COLS * DATA_W - INFO_W) / PAIR_W;
  localparam integer PAIRS0 = (PAIRS0_FIT > PAIRS) ? PAIRS : PAIRS0_FIT;
  localparam USED0 = PAIR_W * (PAIRS - PAIRS0) + SMP_NL > COLS * DATA_W;  // map in word 0
  localparam integer WORD0_W = PAIR_W * PAIRS0 + INFO_W + (USED0 ? SMP_NL : 0);
  localparam integer WORD1_W = PAIR_W * (PAIRS - PAIRS0) + (USED0 ? 0 : SMP_NL);
  localparam integer COLS0 = (WORD0_W + DATA_W - 1) / DATA_W;  // codewords of word 0
  localparam integer COLS1 = (WORD1_W + DATA_W - 1) / DATA_W;

  // EVENTS
  localparam integer EVN_W = 24;
  localparam integer SLOTS = 8;
  localparam [3:0] SLOTS_FULL = 4'd8;
  localparam integer DESC_W = EVN_W + SMP_BCID_W + 2 + 7 + 1 + 2;

  // REGISTERS, word addresses inside the region
  localparam [15:0] REG_CFG = SMP_L1_CFG - SMP_L1_BASE;
  localparam [15:0] REG_STATUS = SMP_L1_STATUS - SMP_L1_BASE;
  localparam [15:0] REG_EVCNT = SMP_L1_EVCNT - SMP_L1_BASE;
  localparam [15:0] REG_OVF = SMP_L1_OVF - SMP_L1_BASE;
  localparam [15:0] REG_STICKY = SMP_L1_STICKY - SMP_L1_BASE;
  localparam [15:0] REG_ECC_CNT = SMP_L1_ECC_CNT - SMP_L1_BASE;
  localparam [15:0] REG_PAR_CNT = SMP_L1_PAR_CNT - SMP_L1_BASE;
  localparam [15:0] REG_ECC_ADDR = SMP_L1_ECC_ADDR - SMP_L1_BASE;
  localparam [15:0] REG_INJ = SMP_L1_INJ - SMP_L1_BASE;
  localparam [15:0] REG_CMD = SMP_L1_CMD - SMP_L1_BASE;
  localparam integer INJ_W = SMP_L1_INJ_DOUBLE + 1;
  localparam [6:0] RESET_LATENCY = SMP_L1_CFG_RESET[SMP_L1_CFG_LATENCY_LSB+:7];
  localparam [1:0] RESET_WINDOW = SMP_L1_CFG_RESET[SMP_L1_CFG_WINDOW_LSB+:2];
  localparam [2:0] RESET_BUSY_THR = SMP_L1_CFG_RESET[SMP_L1_CFG_BUSY_THR_LSB+:3];

  input clk_sys;
  input rst_sys_n;
  input tim_run;
  input tim_strobe;
  input tim_last;
  input [3:0] tim_phase;
  input [SMP_BCID_W-1:0] tim_bc;
  input tim_l1a;
  input tim_ecr;
  input [SMP_BCID_W-1:0] cfg_orbit_len;
  input [SMP_BCID_W-1:0] cfg_trig_age;
  input [SMP_NUM_OUT*REC_W-1:0] srt_top_rec_q;
  input [SMP_MULT_VEC_W-1:0] mlt_count_q;
  input [SMP_NL-1:0] dec_used_q;
  input [SMP_XCH_ENDS-1:0] xch_used;
  input spy_playback;
  input [SMP_RBUS_AW-1:0] rbus_addr;
  input [31:0] rbus_wdata;
  input [31:0] rbus_wmask;
  input rbus_l1_wr;
  output [31:0] rbus_l1_rdata;
  output rbus_l1_refuse;
  output [3:0] l1_irq;
  output [SMP_TX_W-1:0] ro_tdata;
  output ro_tvalid;
  input ro_tready;
  output ro_tlast;
  output busy;

  // Errors reported in one cycle, one per column
  function [1:0] count_ones;
    input [COLS-1:0] bits;
    integer i;
    begin
      count_ones = 2'd0;
      for (i = 0; i < COLS; i = i + 1) count_ones = count_ones + {1'b0, bits[i]};
    end
  endfunction

  function [15:0] count_add;
    input [15:0] count;
    input [1:0] step;
    reg [16:0] sum;
    begin
      sum = {1'b0, count} + {15'd0, step};
      count_add = sum[16] ? 16'hffff : sum[15:0];
    end
  endfunction

  // CROSSING COUNT
  // Crossing 0 starts at the first strobe. FILLED is set at the strobe edge
  // of crossing 2**XING_AW + 2, when every address holds a record.
  reg l1_on_q;
  reg [XING_AW-1:0] l1_xing_q;  // crossing number modulo the depth
  reg l1_wrapped_q;  // crossing number reached the depth
  reg l1_filled_q;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      l1_on_q <= 1'b0;
      l1_xing_q <= {XING_AW{1'b0}};
      l1_wrapped_q <= 1'b0;
      l1_filled_q <= 1'b0;
    end else begin
      if (tim_strobe) l1_on_q <= 1'b1;
      if (tim_last && l1_on_q) begin
        l1_xing_q <= l1_xing_q + {{(XING_AW - 1) {1'b0}}, 1'b1};
        if (&l1_xing_q) l1_wrapped_q <= 1'b1;
        if (l1_wrapped_q && (l1_xing_q == {{(XING_AW - 1) {1'b0}}, 1'b1})) l1_filled_q <= 1'b1;
      end
    end
  end

  // The TTC pulses arrive one cycle after the port sample, so the bunch
  // counter is delayed to match, and a pulse seen in cycle 0 belongs to the
  // previous crossing.
  reg [SMP_BCID_W-1:0] l1_bc_q;

  always @(posedge clk_sys) begin
    l1_bc_q <= tim_bc;
  end

  // CONFIGURATION
  reg [6:0] l1_lat_q;
  reg [1:0] l1_win_q;
  reg [2:0] l1_thr_q;
  reg [6:0] l1_act_lat_q;  // values for L1As of the current crossing
  reg [1:0] l1_act_win_q;

  wire [31:0] l1_cfg_word = {17'd0, l1_thr_q, 2'd0, l1_win_q, 1'b0, l1_lat_q};
  wire [6:0] l1_new_lat = (l1_lat_q & ~rbus_wmask[SMP_L1_CFG_LATENCY_LSB+:7]) |
      (rbus_wdata[SMP_L1_CFG_LATENCY_LSB+:7] & rbus_wmask[SMP_L1_CFG_LATENCY_LSB+:7]);
  wire [1:0] l1_new_win = (l1_win_q & ~rbus_wmask[SMP_L1_CFG_WINDOW_LSB+:2]) |
      (rbus_wdata[SMP_L1_CFG_WINDOW_LSB+:2] & rbus_wmask[SMP_L1_CFG_WINDOW_LSB+:2]);
  wire [2:0] l1_new_thr = (l1_thr_q & ~rbus_wmask[SMP_L1_CFG_BUSY_THR_LSB+:3]) |
      (rbus_wdata[SMP_L1_CFG_BUSY_THR_LSB+:3] & rbus_wmask[SMP_L1_CFG_BUSY_THR_LSB+:3]);
  wire l1_cfg_bad = (l1_new_win == 2'd0) || ({5'd0, l1_new_win} >= l1_new_lat) ||
      (l1_new_thr == 3'd0);

  wire l1_sel_cfg = rbus_addr == REG_CFG[SMP_RBUS_AW+1:2];
  wire l1_wr_cfg = rbus_l1_wr && l1_sel_cfg;
  wire l1_wr_ovf = rbus_l1_wr && (rbus_addr == REG_OVF[SMP_RBUS_AW+1:2]) && (|rbus_wmask);
  wire l1_wr_sticky = rbus_l1_wr && (rbus_addr == REG_STICKY[SMP_RBUS_AW+1:2]);
  wire l1_clr_overflow = l1_wr_sticky && rbus_wdata[SMP_L1_STICKY_OVERFLOW] &&
      rbus_wmask[SMP_L1_STICKY_OVERFLOW];

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      l1_lat_q <= RESET_LATENCY;
      l1_win_q <= RESET_WINDOW;
      l1_thr_q <= RESET_BUSY_THR;
      l1_act_lat_q <= RESET_LATENCY;
      l1_act_win_q <= RESET_WINDOW;
    end else begin
      if (l1_wr_cfg && !l1_cfg_bad) begin
        l1_lat_q <= l1_new_lat;
        l1_win_q <= l1_new_win;
        l1_thr_q <= l1_new_thr;
      end
      if (tim_strobe) begin
        l1_act_lat_q <= l1_lat_q;
        l1_act_win_q <= l1_win_q;
      end
    end
  end

  // LEVEL-1 ACCEPT
  // Only the first L1A of a crossing is taken.
  reg l1_seen_q;  // an L1A of the current crossing was taken
  reg [3:0] l1_stored_q;  // stored events of the previous cycle
  reg l1_last_xfer_q;
  reg [EVN_W-1:0] l1_evn_q;
  reg l1_lost_q;
  reg [15:0] l1_ovf_q;
  reg l1_sticky_q;
  reg l1_busy_q;

  wire l1_arrive = tim_l1a && l1_on_q && !l1_seen_q;
  wire l1_full = (l1_stored_q == SLOTS_FULL);
  wire l1_refuse = l1_arrive && l1_full;
  wire l1_accept = l1_arrive && !l1_full;
  wire [3:0] l1_stored_next = l1_stored_q + {3'd0, l1_accept} - {3'd0, l1_last_xfer_q};
  wire [EVN_W-1:0] l1_evn_base = tim_ecr ? {EVN_W{1'b0}} : l1_evn_q;

  // The carries of the increment come from the register alone, and the L1A
  // only gates them, so tim_l1a stays off the carry chain on its way to the
  // L1_EVCNT read. The keep stops Yosys from merging the L1A into the head of
  // the AND chain, which it also does to an adder or a mux of an increment.
  (* keep *) wire [EVN_W-1:0] l1_evn_carry;
  genvar bit_index;

  assign l1_evn_carry[0] = 1'b1;
  generate
    for (bit_index = 1; bit_index < EVN_W; bit_index = bit_index + 1) begin : g_evn_carry
      assign l1_evn_carry[bit_index] = l1_evn_carry[bit_index-1] & l1_evn_q[bit_index-1];
    end
  endgenerate

  wire [EVN_W-1:0] l1_evn_next = tim_ecr ? {{(EVN_W - 1) {1'b0}}, l1_arrive} :
      l1_evn_q ^ ({EVN_W{l1_arrive}} & l1_evn_carry);

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      l1_seen_q <= 1'b0;
      l1_stored_q <= 4'd0;
      l1_evn_q <= {EVN_W{1'b0}};
      l1_lost_q <= 1'b0;
      l1_ovf_q <= 16'd0;
      l1_sticky_q <= 1'b0;
      l1_busy_q <= 1'b1;
    end else begin
      if (tim_strobe) l1_seen_q <= 1'b0;
      else if (tim_l1a && l1_on_q) l1_seen_q <= 1'b1;
      l1_stored_q <= l1_stored_next;
      l1_evn_q <= l1_evn_next;
      if (l1_refuse) l1_lost_q <= 1'b1;
      else if (l1_accept) l1_lost_q <= 1'b0;

      if (l1_wr_ovf) l1_ovf_q <= {15'd0, l1_refuse};
      else if (l1_refuse && !(&l1_ovf_q)) l1_ovf_q <= l1_ovf_q + 16'd1;
      l1_sticky_q <= (l1_sticky_q && !l1_clr_overflow) || l1_refuse;

      l1_busy_q   <= (l1_stored_next >= {1'b0, l1_thr_q}) || !l1_filled_q;
    end
  end

  // UNWRITTEN RECORDS
  // Records before crossing 0 lead the window, so a count of them is enough.
  wire [XING_AW-1:0] l1_l1a_xing = tim_strobe ? l1_xing_q - {{(XING_AW - 1) {1'b0}}, 1'b1} :
      l1_xing_q;
  wire [7:0] l1_young = {1'b0, l1_act_lat_q} - {{(8 - XING_AW) {1'b0}}, l1_l1a_xing};
  wire l1_reaches_unwritten = !l1_wrapped_q && !l1_young[7] && (l1_young != 8'd0);
  wire [1:0] l1_unwritten = !l1_reaches_unwritten ? 2'd0 :
      (l1_young >= {6'd0, l1_act_win_q}) ? l1_act_win_q : l1_young[1:0];

  // DESCRIPTOR FIFO
  // Pointers carry a wrap bit. Events are pushed on accept, copied in order
  // and popped when their last beat is issued.
  reg [DESC_W-1:0] l1_desc_q[0:SLOTS-1];
  reg [3:0] l1_wr_ptr_q;
  reg [3:0] l1_copy_ptr_q;
  reg [3:0] l1_rd_ptr_q;
  wire l1_ro_pop;

  always @(posedge clk_sys) begin
    if (l1_accept) begin
      l1_desc_q[l1_wr_ptr_q[2:0]] <= {
        l1_unwritten, l1_lost_q, l1_act_lat_q, l1_act_win_q, l1_bc_q, l1_evn_base
      };
    end
  end

  wire [8:0] l1_copy_desc = l1_desc_q[l1_copy_ptr_q[2:0]][EVN_W+SMP_BCID_W+:9];
  wire [DESC_W-1:0] l1_head_desc = l1_desc_q[l1_rd_ptr_q[2:0]];
  wire [1:0] l1_copy_win = l1_copy_desc[1:0];
  wire [6:0] l1_copy_lat = l1_copy_desc[8:2];
  wire [1:0] l1_copy_unwritten = l1_desc_q[l1_copy_ptr_q[2:0]][EVN_W+SMP_BCID_W+10+:2];
  wire [1:0] l1_head_win = l1_head_desc[EVN_W+SMP_BCID_W+:2];
  wire [6:0] l1_head_lat = l1_head_desc[EVN_W+SMP_BCID_W+2+:7];
  wire l1_head_lost = l1_head_desc[EVN_W+SMP_BCID_W+9];
  wire [1:0] l1_head_unwritten = l1_head_desc[EVN_W+SMP_BCID_W+10+:2];
  wire l1_head_ready = (l1_rd_ptr_q != l1_copy_ptr_q);
  reg [3*SLOTS-1:0] l1_hflags_q;  // {PLAYBACK, UNCORRECTABLE, CORRECTED} header flags per slot

  // The flags of the head slot are complete two cycles after the copy, when
  // the header lands in the output queue at the earliest.
  wire [2:0] l1_head_flags = l1_hflags_q[3*l1_rd_ptr_q[2:0]+:3];

  wire [SMP_TX_W-1:0] l1_head_beat = {
    11'd0,
    l1_head_flags,
    (l1_head_unwritten != 2'd0),
    l1_head_lost,
    1'b0,
    l1_head_lat,
    2'd0,
    l1_head_win,
    l1_head_desc[EVN_W+:SMP_BCID_W],
    l1_head_desc[EVN_W-1:0]
  };

  // COPY
  // The window of an L1A in crossing t is read in cycles 2 to 2W + 1 of
  // crossing t + 1 and written to its slot two cycles later. Unwritten
  // records are neither read nor written.
  reg l1_copy_next_q;  // accepted L1A of this crossing
  reg l1_copy_q;  // copy runs in this crossing
  reg [XING_AW-1:0] l1_copy_rec_q;

  wire [3:0] l1_copy_end = {1'b0, l1_copy_win, 1'b0} + 4'd2;
  wire [2:0] l1_copy_step = tim_phase[2:0] - 3'd2;  // {record, word}
  wire l1_copy_rd = l1_copy_q && (tim_phase >= 4'd2) && (tim_phase < l1_copy_end);
  wire l1_pm_rd = l1_copy_rd && (l1_copy_step[2:1] >= l1_copy_unwritten);
  wire l1_copy_done = l1_copy_q && (tim_phase == l1_copy_end + 4'd1);

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      l1_copy_next_q <= 1'b0;
      l1_copy_q <= 1'b0;
      l1_copy_rec_q <= {XING_AW{1'b0}};
      l1_wr_ptr_q <= 4'd0;
      l1_copy_ptr_q <= 4'd0;
      l1_rd_ptr_q <= 4'd0;
    end else begin
      if (tim_strobe) begin
        l1_copy_q <= l1_copy_next_q || l1_accept;
        l1_copy_next_q <= 1'b0;
      end else begin
        if (l1_accept) l1_copy_next_q <= 1'b1;
        if (l1_copy_done) begin
          l1_copy_q <= 1'b0;
          l1_copy_ptr_q <= l1_copy_ptr_q + 4'd1;
        end
      end
      if (tim_phase == 4'd1) l1_copy_rec_q <= l1_xing_q + ~l1_copy_lat[XING_AW-1:0];
      else if (l1_copy_rd && tim_phase[0])
        l1_copy_rec_q <= l1_copy_rec_q + {{(XING_AW - 1) {1'b0}}, 1'b1};
      if (l1_accept) l1_wr_ptr_q <= l1_wr_ptr_q + 4'd1;
      if (l1_ro_pop) l1_rd_ptr_q <= l1_rd_ptr_q + 4'd1;
    end
  end

  // INJECTION
  // A command arms its flip from the completing cycle on, and the flip is
  // taken only by a read or write issued after that cycle. A command in the
  // cycle that takes a pending flip arms the next one.
  reg [INJ_W-1:0] l1_inj_q;
  reg l1_inj_pend_q;
  reg l1_par_pend_q;
  reg l1_inj_new_q;  // completing cycle of an INJ command
  reg l1_par_new_q;
  wire l1_inj_taken;
  wire l1_par_taken;

  wire l1_sel_inj = rbus_addr == REG_INJ[SMP_RBUS_AW+1:2];
  wire l1_wr_inj = rbus_l1_wr && l1_sel_inj;
  wire l1_wr_cmd = rbus_l1_wr && (rbus_addr == REG_CMD[SMP_RBUS_AW+1:2]);
  wire [INJ_W-1:0] l1_new_inj = (l1_inj_q & ~rbus_wmask[INJ_W-1:0]) |
      (rbus_wdata[INJ_W-1:0] & rbus_wmask[INJ_W-1:0]);
  wire l1_new_inj_col = l1_new_inj[SMP_L1_INJ_COL];
  wire l1_inj_bad = l1_inj_pend_q || l1_par_pend_q ||
      (l1_new_inj[SMP_L1_INJ_DOUBLE] &&
       (l1_new_inj[SMP_L1_INJ_BIT2_LSB+:8] == l1_new_inj[SMP_L1_INJ_BIT_LSB+:8])) ||
      (l1_new_inj_col && ((COLS == 1) || l1_new_inj[SMP_L1_INJ_WORD]));
  wire l1_cmd_inj = l1_wr_cmd && rbus_wdata[SMP_L1_CMD_INJ] && rbus_wmask[SMP_L1_CMD_INJ];
  wire l1_cmd_par = l1_wr_cmd && rbus_wdata[SMP_L1_CMD_PAR] && rbus_wmask[SMP_L1_CMD_PAR];

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      l1_inj_q <= {INJ_W{1'b0}};
      l1_inj_pend_q <= 1'b0;
      l1_par_pend_q <= 1'b0;
      l1_inj_new_q <= 1'b0;
      l1_par_new_q <= 1'b0;
    end else begin
      if (l1_wr_inj && !l1_inj_bad) l1_inj_q <= l1_new_inj;
      l1_inj_pend_q <= l1_cmd_inj || (l1_inj_pend_q && !l1_inj_taken);
      l1_par_pend_q <= l1_cmd_par || (l1_par_pend_q && !l1_par_taken);
      l1_inj_new_q  <= l1_cmd_inj;
      l1_par_new_q  <= l1_cmd_par;
    end
  end

  // PIPELINE
  wire [MEM_W-1:0] l1_pm_rdata;

  smp_l1_rec #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP),
      .XING_AW   (XING_AW),
      .MEM_W     (MEM_W),
      .PAIRS0    (PAIRS0)
  ) u_rec (
      .clk_sys      (clk_sys),
      .tim_run      (tim_run),
      .tim_phase    (tim_phase),
      .tim_bc       (tim_bc),
      .cfg_trig_age (cfg_trig_age),
      .cfg_orbit_len(cfg_orbit_len),
      .srt_top_rec_q(srt_top_rec_q),
      .mlt_count_q  (mlt_count_q),
      .dec_used_q   (dec_used_q),
      .xch_used     (xch_used),
      .spy_playback (spy_playback),
      .l1_on_q      (l1_on_q),
      .l1_xing_q    (l1_xing_q),
      .l1_pm_rd     (l1_pm_rd),
      .l1_pm_rd_addr({l1_copy_rec_q, tim_phase[0]}),
      .l1_pm_rdata  (l1_pm_rdata)
  );

  // DECODE
  wire l1_dm_wr;
  wire [5:0] l1_dm_wr_addr;
  wire [MEM_W-1:0] l1_dm_wdata;
  wire [COLS-1:0] l1_ecc_corr_q;
  wire [COLS-1:0] l1_ecc_unc_q;
  wire [XING_AW-1:0] l1_ecc_xing_q;
  wire l1_ecc_word_q;
  wire [2:0] l1_ecc_slot_q;
  wire l1_rec_play_q;

  smp_l1_copy #(
      .XING_AW (XING_AW),
      .MEM_W   (MEM_W),
      .COLS0   (COLS0),
      .COLS1   (COLS1),
      .PLAY_BIT(WORD0_W - 1)
  ) u_copy (
      .clk_sys      (clk_sys),
      .rst_sys_n    (rst_sys_n),
      .l1_pm_rd     (l1_pm_rd),
      .l1_pm_rd_xing(l1_copy_rec_q),
      .l1_pm_rd_step(l1_copy_step),
      .l1_pm_rdata  (l1_pm_rdata),
      .l1_copy_slot (l1_copy_ptr_q[2:0]),
      .l1_inj_armed (l1_inj_pend_q && !l1_inj_new_q),
      .l1_par_armed (l1_par_pend_q && !l1_par_new_q),
      .l1_inj_bit   (l1_inj_q[SMP_L1_INJ_BIT_LSB+:8]),
      .l1_inj_bit2  (l1_inj_q[SMP_L1_INJ_BIT2_LSB+:8]),
      .l1_inj_col   (l1_inj_q[SMP_L1_INJ_COL]),
      .l1_inj_word  (l1_inj_q[SMP_L1_INJ_WORD]),
      .l1_inj_double(l1_inj_q[SMP_L1_INJ_DOUBLE]),
      .l1_inj_taken (l1_inj_taken),
      .l1_par_taken (l1_par_taken),
      .l1_dm_wr     (l1_dm_wr),
      .l1_dm_wr_addr(l1_dm_wr_addr),
      .l1_dm_wdata  (l1_dm_wdata),
      .l1_ecc_corr_q(l1_ecc_corr_q),
      .l1_ecc_unc_q (l1_ecc_unc_q),
      .l1_ecc_xing_q(l1_ecc_xing_q),
      .l1_ecc_word_q(l1_ecc_word_q),
      .l1_ecc_slot_q(l1_ecc_slot_q),
      .l1_rec_play_q(l1_rec_play_q)
  );

  // READOUT
  wire l1_ro_last_xfer;
  wire [COLS-1:0] l1_par_err_q;

  smp_l1_ro #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP),
      .MEM_W     (MEM_W),
      .PAIRS0    (PAIRS0),
      .COLS0     (COLS0),
      .COLS1     (COLS1)
  ) u_ro (
      .clk_sys          (clk_sys),
      .rst_sys_n        (rst_sys_n),
      .l1_dm_wr         (l1_dm_wr),
      .l1_dm_wr_addr    (l1_dm_wr_addr),
      .l1_dm_wdata      (l1_dm_wdata),
      .l1_head_ready    (l1_head_ready),
      .l1_head_slot     (l1_rd_ptr_q[2:0]),
      .l1_head_win      (l1_head_win),
      .l1_head_unwritten(l1_head_unwritten),
      .l1_head_beat     (l1_head_beat),
      .l1_ro_pop        (l1_ro_pop),
      .l1_ro_last_xfer  (l1_ro_last_xfer),
      .l1_par_err_q     (l1_par_err_q),
      .ro_tdata         (ro_tdata),
      .ro_tvalid        (ro_tvalid),
      .ro_tready        (ro_tready),
      .ro_tlast         (ro_tlast)
  );

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) l1_last_xfer_q <= 1'b0;
    else l1_last_xfer_q <= l1_ro_last_xfer;
  end

  // ERROR COUNTS
  // Reports arrive in the cycle after the derandomizer write or after the
  // readout read lands. A counter write counts the reports of its first
  // access and completing cycles after the clear. A report always sets its
  // sticky flag, whatever W1C write meets it.
  reg [15:0] l1_corr_cnt_q;
  reg [15:0] l1_unc_cnt_q;
  reg [15:0] l1_par_cnt_q;
  reg [2:0] l1_err_sticky_q;  // {PARITY, UNCORRECTABLE, CORRECTED}
  reg [XING_AW-1:0] l1_addr_xing_q;
  reg l1_addr_word_q;
  reg l1_addr_col_q;
  reg l1_addr_unc_q;
  integer slot;

  wire l1_wr_ecc_cnt = rbus_l1_wr && (rbus_addr == REG_ECC_CNT[SMP_RBUS_AW+1:2]) && (|rbus_wmask);
  wire l1_wr_par_cnt = rbus_l1_wr && (rbus_addr == REG_PAR_CNT[SMP_RBUS_AW+1:2]) && (|rbus_wmask);
  wire [2:0] l1_clr_err = {3{l1_wr_sticky}} & rbus_wdata[SMP_L1_STICKY_CORRECTED+:3] &
      rbus_wmask[SMP_L1_STICKY_CORRECTED+:3];
  wire [1:0] l1_corr_count = count_ones(l1_ecc_corr_q);
  wire [1:0] l1_unc_count = count_ones(l1_ecc_unc_q);
  wire [1:0] l1_par_count = count_ones(l1_par_err_q);
  wire [COLS-1:0] l1_ecc_err = l1_ecc_corr_q | l1_ecc_unc_q;
  wire l1_ecc_hit_col1 = (COLS > 1) && l1_ecc_err[COLS-1];

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      l1_corr_cnt_q <= 16'd0;
      l1_unc_cnt_q <= 16'd0;
      l1_par_cnt_q <= 16'd0;
      l1_err_sticky_q <= 3'd0;
      l1_addr_xing_q <= {XING_AW{1'b0}};
      l1_addr_word_q <= 1'b0;
      l1_addr_col_q <= 1'b0;
      l1_addr_unc_q <= 1'b0;
      l1_hflags_q <= {3 * SLOTS{1'b0}};
    end else begin
      if (l1_wr_ecc_cnt) begin
        l1_corr_cnt_q <= {14'd0, l1_corr_count};
        l1_unc_cnt_q  <= {14'd0, l1_unc_count};
      end else begin
        l1_corr_cnt_q <= count_add(l1_corr_cnt_q, l1_corr_count);
        l1_unc_cnt_q  <= count_add(l1_unc_cnt_q, l1_unc_count);
      end
      if (l1_wr_par_cnt) l1_par_cnt_q <= {14'd0, l1_par_count};
      else l1_par_cnt_q <= count_add(l1_par_cnt_q, l1_par_count);

      l1_err_sticky_q <= (l1_err_sticky_q & ~l1_clr_err) |
          {(|l1_par_err_q), (|l1_ecc_unc_q), (|l1_ecc_corr_q)};

      if (|l1_ecc_err) begin
        l1_addr_xing_q <= l1_ecc_xing_q;
        l1_addr_word_q <= l1_ecc_word_q;
        l1_addr_col_q  <= l1_ecc_hit_col1;
        l1_addr_unc_q  <= l1_ecc_hit_col1 ? l1_ecc_unc_q[COLS-1] : l1_ecc_unc_q[0];
      end

      // A slot is cleared when its event is accepted, long after the copy of
      // the event that held it before.
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (l1_accept && (l1_wr_ptr_q[2:0] == slot[2:0])) begin
          l1_hflags_q[3*slot+:3] <= 3'd0;
        end else if (l1_ecc_slot_q == slot[2:0]) begin
          l1_hflags_q[3*slot+:3] <= l1_hflags_q[3*slot+:3] |
              {l1_rec_play_q, (|l1_ecc_unc_q), (|l1_ecc_corr_q)};
        end
      end
    end
  end

  // REGISTER READ
  reg [31:0] l1_rdata;

  always @* begin
    case (rbus_addr)
      REG_CFG[SMP_RBUS_AW+1:2]: l1_rdata = l1_cfg_word;
      REG_STATUS[SMP_RBUS_AW+1:2]:
      l1_rdata = {24'd0, l1_par_pend_q, l1_inj_pend_q, l1_filled_q, l1_busy_q, l1_stored_next};
      REG_EVCNT[SMP_RBUS_AW+1:2]: l1_rdata = {{(32 - EVN_W) {1'b0}}, l1_evn_next};
      REG_OVF[SMP_RBUS_AW+1:2]: l1_rdata = {16'd0, l1_ovf_q};
      REG_STICKY[SMP_RBUS_AW+1:2]: l1_rdata = {28'd0, l1_err_sticky_q, l1_sticky_q};
      REG_ECC_CNT[SMP_RBUS_AW+1:2]: l1_rdata = {l1_unc_cnt_q, l1_corr_cnt_q};
      REG_PAR_CNT[SMP_RBUS_AW+1:2]: l1_rdata = {16'd0, l1_par_cnt_q};
      REG_ECC_ADDR[SMP_RBUS_AW+1:2]:
      l1_rdata = {
        19'd0,
        l1_addr_unc_q,
        2'd0,
        l1_addr_col_q,
        l1_addr_word_q,
        {(8 - XING_AW) {1'b0}},
        l1_addr_xing_q
      };
      REG_INJ[SMP_RBUS_AW+1:2]: l1_rdata = {{(32 - INJ_W) {1'b0}}, l1_inj_q};
      default: l1_rdata = 32'd0;
    endcase
  end

  assign rbus_l1_rdata = l1_rdata;
  // The register file qualifies the refusal with its own write strobe, so the
  // late write input of the bus stays off this output.
  assign rbus_l1_refuse = (l1_sel_cfg && l1_cfg_bad) || (l1_sel_inj && l1_inj_bad);
  assign l1_irq = {l1_err_sticky_q, l1_sticky_q};
  assign busy = l1_busy_q;

endmodule
