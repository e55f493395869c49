// Record staging and the pipeline memory of the level-1 pipeline.
module smp_l1_rec #(
    parameter integer NUM_BARREL = 8,
    parameter integer NUM_ENDCAP = 16,
    parameter integer XING_AW = 7,
    parameter integer MEM_W = 256,
    parameter integer PAIRS0 = 3
) (
    clk_sys,
    tim_run,
    tim_phase,
    tim_bc,
    cfg_trig_age,
    cfg_orbit_len,
    srt_top_rec_q,
    mlt_count_q,
    dec_used_q,
    xch_used,
    spy_playback,
    l1_on_q,
    l1_xing_q,
    l1_pm_rd,
    l1_pm_rd_addr,
    l1_pm_rdata
);

  `include "smp_defs.vh"
  `include "smp_build.vh"

  localparam integer XING = SMP_CYC_PER_XING;
  localparam integer REC_W = SMP_REC_W;
  localparam integer PAIR_W = 2 * REC_W;
  localparam integer INFO_W = SMP_BCID_W + SMP_MULT_VEC_W;
  localparam integer PM_AW = XING_AW + 1;
  localparam integer COL_W = 256;
  localparam integer DATA_W = 247;
  localparam integer CHECK_W = COL_W - DATA_W;
  localparam integer COLS = MEM_W / COL_W;
  localparam integer DATA_ALL_W = COLS * DATA_W;  // data bits of a word over its columns
  localparam integer PAIRS = SMP_NUM_OUT / 2;
  localparam USED0 = PAIR_W * (PAIRS - PAIRS0) + SMP_NL > DATA_ALL_W;  // used-link map in word 0
  localparam integer WORD0_W = PAIR_W * PAIRS0 + INFO_W + (USED0 ? SMP_NL : 0) + SMP_XCH_ENDS + 1;
  localparam integer WORD1_W = PAIR_W * (PAIRS - PAIRS0) + (USED0 ? 0 : SMP_NL);

  // WRITE CYCLES, counted from the strobe of the record's crossing
  localparam integer WR0_CYCLE = 2 * XING + 9;
  localparam integer WR1_CYCLE = 2 * XING + 10;
  localparam [3:0] WR0_PHASE = 4'd9;
  localparam [3:0] WR1_PHASE = 4'd10;

  // HOLD WINDOWS OF THE INPUTS
  // The sorter result holds for one crossing from the cycle before TX_START,
  // the multiplicities up to cycle SMP_SLICE_START + 15, the used links up to
  // cycle 12, and the frame BCID, the exchange-used bits and the playback
  // bit are taken from the values of cycle 10.
  localparam integer SRT_FIRST = SMP_TX_START - 1;
  localparam integer SRT_LAST = SRT_FIRST + XING - 1;
  localparam integer MULT_LAST = SMP_SLICE_START + 15;
  localparam integer USED_LAST = 12;
  localparam integer BCID_LAST = 10;
  localparam SRT0_LIVE = (SRT_FIRST <= WR0_CYCLE) && (SRT_LAST >= WR0_CYCLE);
  localparam SRT1_LIVE = (SRT_FIRST <= WR1_CYCLE) && (SRT_LAST >= WR1_CYCLE);
  localparam integer MULT_STAGES = (WR0_CYCLE - MULT_LAST - 1) / XING + 1;
  localparam integer USED_STAGES = ((USED0 ? WR0_CYCLE : WR1_CYCLE) - USED_LAST - 1) / XING + 1;
  localparam integer BCID_STAGES = (WR0_CYCLE - BCID_LAST - 1) / XING + 1;
  localparam integer SRT_LOAD_CYCLE = SRT_LAST % XING;
  localparam integer MULT_LOAD_CYCLE = MULT_LAST % XING;
  localparam integer USED_LOAD_CYCLE = USED_LAST % XING;
  localparam [3:0] SRT_LOAD_PHASE = SRT_LOAD_CYCLE[3:0];
  localparam [3:0] MULT_LOAD_PHASE = MULT_LOAD_CYCLE[3:0];
  localparam [3:0] USED_LOAD_PHASE = USED_LOAD_CYCLE[3:0];
  localparam [3:0] BCID_LOAD_PHASE = BCID_LAST[3:0];

  input clk_sys;
  input tim_run;
  input [3:0] tim_phase;
  input [SMP_BCID_W-1:0] tim_bc;
  input [SMP_BCID_W-1:0] cfg_trig_age;
  input [SMP_BCID_W-1:0] cfg_orbit_len;
  input [SMP_NUM_OUT*REC_W-1:0] srt_top_rec_q;
  input [SMP_MULT_VEC_W-1:0] mlt_count_q;
  input [SMP_NL-1:0] dec_used_q;
  input [SMP_XCH_ENDS-1:0] xch_used;  // {upper, lower}
  input spy_playback;
  input l1_on_q;
  input [XING_AW-1:0] l1_xing_q;
  input l1_pm_rd;
  input [PM_AW-1:0] l1_pm_rd_addr;
  output [MEM_W-1:0] l1_pm_rdata;

  generate
    if ((WORD0_W > DATA_ALL_W) || (WORD1_W > DATA_ALL_W) || (MEM_W % COL_W != 0)) begin : g_width_error
      $error("smp_l1_rec: record does not fit two memory words");
    end
    if ((!SRT0_LIVE && (WR0_CYCLE <= SRT_LAST || WR0_CYCLE > SRT_LAST + XING)) ||
        (!SRT1_LIVE && (WR1_CYCLE <= SRT_LAST || WR1_CYCLE > SRT_LAST + XING))) begin : g_srt_error
      $error("smp_l1_rec: sorter result cannot be staged once for the write cycles");
    end
  endgenerate

  // FRAME BCID
  wire [SMP_BCID_W:0] rec_age_diff = {1'b0, tim_bc} - {1'b0, cfg_trig_age};
  wire [SMP_BCID_W-1:0] rec_bcid = rec_age_diff[SMP_BCID_W] ?
      rec_age_diff[SMP_BCID_W-1:0] + cfg_orbit_len : rec_age_diff[SMP_BCID_W-1:0];

  // STAGING
  // Every input that is gone before its write cycle is copied in the last
  // cycle of its hold window and passed on once per crossing after that.
  wire [SMP_NUM_OUT*REC_W-1:0] rec_srt;
  wire [SMP_MULT_VEC_W-1:0] rec_mult;
  wire [SMP_NL-1:0] rec_used;
  wire [SMP_BCID_W-1:0] rec_bcid_wr;
  wire [SMP_XCH_ENDS-1:0] rec_xch;
  wire rec_play;

  reg [MULT_STAGES*SMP_MULT_VEC_W-1:0] rec_mult_q;
  reg [USED_STAGES*SMP_NL-1:0] rec_used_q;
  reg [BCID_STAGES*SMP_BCID_W-1:0] rec_bcid_q;
  reg [BCID_STAGES*SMP_XCH_ENDS-1:0] rec_xch_q;
  reg [BCID_STAGES-1:0] rec_play_q;
  integer stage;

  always @(posedge clk_sys) begin
    if (tim_run && (tim_phase == MULT_LOAD_PHASE)) begin
      rec_mult_q[0+:SMP_MULT_VEC_W] <= mlt_count_q;
      for (stage = 1; stage < MULT_STAGES; stage = stage + 1) begin
        rec_mult_q[stage*SMP_MULT_VEC_W+:SMP_MULT_VEC_W] <=
            rec_mult_q[(stage-1)*SMP_MULT_VEC_W+:SMP_MULT_VEC_W];
      end
    end
    if (tim_run && (tim_phase == USED_LOAD_PHASE)) begin
      rec_used_q[0+:SMP_NL] <= dec_used_q;
      for (stage = 1; stage < USED_STAGES; stage = stage + 1) begin
        rec_used_q[stage*SMP_NL+:SMP_NL] <= rec_used_q[(stage-1)*SMP_NL+:SMP_NL];
      end
    end
    if (tim_run && (tim_phase == BCID_LOAD_PHASE)) begin
      rec_bcid_q[0+:SMP_BCID_W]  <= rec_bcid;
      rec_xch_q[0+:SMP_XCH_ENDS] <= xch_used;
      rec_play_q[0] <= spy_playback;
      for (stage = 1; stage < BCID_STAGES; stage = stage + 1) begin
        rec_bcid_q[stage*SMP_BCID_W+:SMP_BCID_W] <= rec_bcid_q[(stage-1)*SMP_BCID_W+:SMP_BCID_W];
        rec_xch_q[stage*SMP_XCH_ENDS+:SMP_XCH_ENDS] <=
            rec_xch_q[(stage-1)*SMP_XCH_ENDS+:SMP_XCH_ENDS];
        rec_play_q[stage] <= rec_play_q[stage-1];
      end
    end
  end

  assign rec_mult = rec_mult_q[(MULT_STAGES-1)*SMP_MULT_VEC_W+:SMP_MULT_VEC_W];
  assign rec_used = rec_used_q[(USED_STAGES-1)*SMP_NL+:SMP_NL];
  assign rec_bcid_wr = rec_bcid_q[(BCID_STAGES-1)*SMP_BCID_W+:SMP_BCID_W];
  assign rec_xch = rec_xch_q[(BCID_STAGES-1)*SMP_XCH_ENDS+:SMP_XCH_ENDS];
  assign rec_play = rec_play_q[BCID_STAGES-1];

  genvar pair;
  generate
    for (pair = 0; pair < SMP_NUM_OUT / 2; pair = pair + 1) begin : g_pair
      localparam LIVE = (pair < PAIRS0) ? SRT0_LIVE : SRT1_LIVE;
      if (LIVE) begin : g_live
        assign rec_srt[PAIR_W*pair+:PAIR_W] = srt_top_rec_q[PAIR_W*pair+:PAIR_W];
      end else begin : g_stage
        reg [PAIR_W-1:0] srt_q;
        always @(posedge clk_sys) begin
          if (tim_run && (tim_phase == SRT_LOAD_PHASE)) srt_q <= srt_top_rec_q[PAIR_W*pair+:PAIR_W];
        end
        assign rec_srt[PAIR_W*pair+:PAIR_W] = srt_q;
      end
    end

  endgenerate

  // RECORD WORDS
  // Word 0 holds the first PAIRS0 candidate pairs, the multiplicities and the
  // frame BCID, word 1 the other pairs. The used-link map goes after the
  // pairs of word 1 when it fits there, and after the BCID otherwise. The
  // exchange-used bits, lower end first, and the playback bit end word 0.
  wire [DATA_ALL_W-1:0] rec_data0;
  wire [DATA_ALL_W-1:0] rec_data1;

  generate
    if (USED0) begin : g_used_word0
      assign rec_data0 = {
        {(DATA_ALL_W - WORD0_W) {1'b0}},
        rec_play,
        rec_xch,
        rec_used,
        rec_bcid_wr,
        rec_mult,
        rec_srt[PAIR_W*PAIRS0-1:0]
      };
      assign rec_data1 = {
        {(DATA_ALL_W - WORD1_W) {1'b0}}, rec_srt[SMP_NUM_OUT*REC_W-1:PAIR_W*PAIRS0]
      };
    end else if (PAIRS0 < PAIRS) begin : g_used_word1
      assign rec_data0 = {
        {(DATA_ALL_W - WORD0_W) {1'b0}},
        rec_play,
        rec_xch,
        rec_bcid_wr,
        rec_mult,
        rec_srt[PAIR_W*PAIRS0-1:0]
      };
      assign rec_data1 = {
        {(DATA_ALL_W - WORD1_W) {1'b0}}, rec_used, rec_srt[SMP_NUM_OUT*REC_W-1:PAIR_W*PAIRS0]
      };
    end else begin : g_used_alone
      assign rec_data0 = {
        {(DATA_ALL_W - WORD0_W) {1'b0}}, rec_play, rec_xch, rec_bcid_wr, rec_mult, rec_srt
      };
      assign rec_data1 = {{(DATA_ALL_W - SMP_NL) {1'b0}}, rec_used};
    end
  endgenerate

  // ENCODE
  // Each column carries DATA_W data bits and its check bits above them. A
  // column without data encodes to all zero.
  wire rec_wr_half = (tim_phase == WR1_PHASE);
  wire [DATA_ALL_W-1:0] rec_data = rec_wr_half ? rec_data1 : rec_data0;
  wire [MEM_W-1:0] rec_wdata;
  genvar col;

  generate
    for (col = 0; col < COLS; col = col + 1) begin : g_enc
      wire [ DATA_W-1:0] data = rec_data[col*DATA_W+:DATA_W];
      wire [CHECK_W-1:0] check;

      smp_secded_enc #(
          .DATA_W (DATA_W),
          .CHECK_W(CHECK_W)
      ) u_enc (
          .enc_data (data),
          .enc_check(check)
      );

      assign rec_wdata[col*COL_W+:COL_W] = {check, data};
    end
  endgenerate

  // PIPELINE MEMORY
  // The record of crossing n is written at address n modulo the depth in
  // cycles 9 and 10 of crossing n + 2.
  wire rec_wr = l1_on_q && ((tim_phase == WR0_PHASE) || (tim_phase == WR1_PHASE));
  wire [XING_AW-1:0] rec_wr_xing = l1_xing_q - {{(XING_AW - 2) {1'b0}}, 2'd2};
  wire [PM_AW-1:0] rec_addr = rec_wr ? {rec_wr_xing, rec_wr_half} : l1_pm_rd_addr;

  smp_ram_sp #(
      .DEPTH(2 << XING_AW),
      .WIDTH(MEM_W),
      .AW   (PM_AW)
  ) u_pipe_ram (
      .clk  (clk_sys),
      .ce   (rec_wr | l1_pm_rd),
      .we   (rec_wr),
      .addr (rec_addr),
      .wdata(rec_wdata),
      .rdata(l1_pm_rdata)
  );

endmodule
