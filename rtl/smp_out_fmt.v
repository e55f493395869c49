// Output frames of both TX ports, one 64-bit word per cycle with a word-parallel CRC.
module smp_out_fmt #(
    parameter integer NUM_BARREL = 32,
    parameter integer NUM_ENDCAP = 72
) (
    clk_sys,
    rst_sys_n,
    tim_run,
    tim_strobe,
    tim_phase,
    tim_bc,
    cfg_trig_age,
    cfg_orbit_len,
    srt_top_rec_q,
    mlt_count_q,
    dec_used_q,
    xch_used,
    spy_playback,
    tx0_data,
    tx0_sof,
    tx1_data,
    tx1_sof
);

  `include "smp_defs.vh"
  `include "smp_build.vh"

  localparam integer REC_W = SMP_REC_W;
  localparam integer XING = SMP_CYC_PER_XING;
  localparam integer TX_START = SMP_TX_START;
  localparam integer LOAD_START = TX_START - 1;  // word 0 enters the output register
  localparam integer ARM_CYCLE = (LOAD_START - 1) % XING;  // cycle before the first load
  localparam integer ARM_STROBES = (LOAD_START - 1) / XING + 1;  // strobes seen by then
  localparam integer STROBE_W = $clog2(ARM_STROBES + 1);
  localparam [3:0] ARM_PHASE = ARM_CYCLE[3:0];
  localparam [STROBE_W-1:0] STROBE_MAX = ARM_STROBES[STROBE_W-1:0];

  // FRAME WORDS
  localparam integer TX0_INFO_WORD = 8;  // BCID and number of candidates
  localparam integer TX1_MULT_WORD = 0;  // BCID and multiplicities
  localparam integer TX1_USED_WORD = 1;  // two words of used links
  localparam integer CRC_WORD = 10;
  localparam integer INFO_COUNT_LSB = 12;
  localparam integer TX1_BCID_LSB = 52;

  // INPUT WINDOWS
  // The multiplicities hold up to cycle SMP_SLICE_START + 15 after the strobe
  // and the used links up to cycle 12. Where a word is loaded later, they are
  // copied in that last cycle.
  localparam integer MULT_LAST = SMP_SLICE_START + 15;
  localparam integer USED_LAST = 12;
  localparam MULT_HOLD = (LOAD_START + TX1_MULT_WORD) > MULT_LAST;
  localparam USED_HOLD = (LOAD_START + TX1_USED_WORD + 1) > USED_LAST;
  localparam integer MULT_LOAD_CYCLE = MULT_LAST % XING;
  localparam integer USED_LOAD_CYCLE = USED_LAST % XING;
  localparam [3:0] MULT_LOAD_PHASE = MULT_LOAD_CYCLE[3:0];
  localparam [3:0] USED_LOAD_PHASE = USED_LOAD_CYCLE[3:0];

  // The BCID, the exchange-used bits and the playback bit are copied at the
  // end of their crossing and kept for two more.
  localparam [3:0] BCID_LOAD_PHASE = SMP_PHASE_LAST[3:0];
  localparam integer TX1_BCID_AGE = (LOAD_START + TX1_MULT_WORD) / XING;
  localparam integer TX0_BCID_AGE = (LOAD_START + TX0_INFO_WORD) / XING;

  localparam integer CRC_IN_W = 8 + SMP_TX_W;

  input clk_sys;
  input rst_sys_n;
  input tim_run;
  input tim_strobe;
  input [3:0] tim_phase;
  input [SMP_BCID_W-1:0] tim_bc;
  input [SMP_BCID_W-1:0] cfg_trig_age;
  input [SMP_BCID_W-1:0] cfg_orbit_len;
  input [SMP_NUM_OUT*REC_W-1:0] srt_top_rec_q;
  input [SMP_MULT_VEC_W-1:0] mlt_count_q;
  input [SMP_NL-1:0] dec_used_q;
  input [SMP_XCH_ENDS-1:0] xch_used;  // {upper, lower}, cycles 4 to 14
  input spy_playback;  // cycles 4 to 10
  output [SMP_TX_W-1:0] tx0_data;
  output tx0_sof;
  output [SMP_TX_W-1:0] tx1_data;
  output tx1_sof;

  // CRC-8
  function [7:0] crc8_word;
    input [7:0] poly;
    input [7:0] crc;
    input [SMP_TX_W-1:0] data;  // bits 7:0 first
    reg [7:0] state;
    integer i;
    integer j;
    begin
      state = crc;
      for (i = 0; i < SMP_TX_W / 8; i = i + 1) begin
        state = state ^ data[8*i+:8];
        for (j = 0; j < 8; j = j + 1) begin
          state = {state[6:0], 1'b0} ^ (state[7] ? poly : 8'h00);
        end
      end
      crc8_word = state;
    end
  endfunction

  // Row k lists the bits of {crc, data} that feed bit k of the next CRC.
  function [8*CRC_IN_W-1:0] crc8_matrix;
    input [7:0] poly;
    reg [CRC_IN_W-1:0] unit;
    reg [7:0] column;
    integer in_bit;
    integer k;
    begin
      crc8_matrix = {8 * CRC_IN_W{1'b0}};
      for (in_bit = 0; in_bit < CRC_IN_W; in_bit = in_bit + 1) begin
        unit = {CRC_IN_W{1'b0}};
        unit[in_bit] = 1'b1;
        column = crc8_word(poly, unit[SMP_TX_W+:8], unit[SMP_TX_W-1:0]);
        for (k = 0; k < 8; k = k + 1) crc8_matrix[CRC_IN_W*k+in_bit] = column[k];
      end
    end
  endfunction

  localparam [8*CRC_IN_W-1:0] CRC_MATRIX = crc8_matrix(SMP_CRC_POLY);

  function [7:0] crc8_next;
    input [7:0] crc;
    input [SMP_TX_W-1:0] data;
    reg [CRC_IN_W-1:0] bits;
    reg [7:0] next;
    integer k;
    begin
      bits = {crc, data};
      for (k = 0; k < 8; k = k + 1) next[k] = ^(CRC_MATRIX[CRC_IN_W*k+:CRC_IN_W] & bits);
      crc8_next = next;
    end
  endfunction

  `include "smp_cand_field.vh"

  // FRAME START
  // Word 0 of the first frame is loaded LOAD_START cycles after the first
  // strobe and leaves the output register one cycle later. From then on the
  // word number follows the phase alone, so nothing but the strobe count can
  // move a frame.
  reg [STROBE_W-1:0] fmt_strobes_q;  // saturating
  reg fmt_on_q;
  wire [STROBE_W:0] fmt_strobes = {1'b0, fmt_strobes_q} + {{STROBE_W{1'b0}}, tim_strobe};

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      fmt_strobes_q <= {STROBE_W{1'b0}};
      fmt_on_q <= 1'b0;
    end else begin
      if (tim_strobe && (fmt_strobes_q != STROBE_MAX)) fmt_strobes_q <= fmt_strobes[STROBE_W-1:0];
      if (tim_run && (fmt_strobes >= {1'b0, STROBE_MAX}) && (tim_phase == ARM_PHASE)) begin
        fmt_on_q <= 1'b1;
      end
    end
  end

  wire [SMP_TX_WORDS-1:0] fmt_word;  // one-hot word being loaded, zero while idle

  genvar word;
  generate
    for (word = 0; word < SMP_TX_WORDS; word = word + 1) begin : g_word
      localparam integer CYCLE = (LOAD_START + word) % XING;
      assign fmt_word[word] = fmt_on_q && tim_run && (tim_phase == CYCLE[3:0]);
    end
  endgenerate

  // FRAME BCID
  wire [SMP_BCID_W:0] fmt_age_diff = {1'b0, tim_bc} - {1'b0, cfg_trig_age};
  wire [SMP_BCID_W-1:0] fmt_bcid = fmt_age_diff[SMP_BCID_W] ?
      fmt_age_diff[SMP_BCID_W-1:0] + cfg_orbit_len : fmt_age_diff[SMP_BCID_W-1:0];
  reg [SMP_BCID_W-1:0] fmt_bcid1_q;  // crossing before the current one
  reg [SMP_BCID_W-1:0] fmt_bcid2_q;  // two crossings back
  reg [SMP_XCH_ENDS-1:0] fmt_xch1_q;
  reg [SMP_XCH_ENDS-1:0] fmt_xch2_q;
  reg fmt_play1_q;
  reg fmt_play2_q;

  always @(posedge clk_sys) begin
    if (tim_run && (tim_phase == BCID_LOAD_PHASE)) begin
      fmt_bcid1_q <= fmt_bcid;
      fmt_bcid2_q <= fmt_bcid1_q;
      fmt_xch1_q  <= xch_used;
      fmt_xch2_q  <= fmt_xch1_q;
      fmt_play1_q <= spy_playback;
      fmt_play2_q <= fmt_play1_q;
    end
  end

  wire [SMP_BCID_W-1:0] fmt_tx1_bcid = (TX1_BCID_AGE == 1) ? fmt_bcid1_q : fmt_bcid2_q;
  wire [SMP_XCH_ENDS-1:0] fmt_tx1_xch = (TX1_BCID_AGE == 1) ? fmt_xch1_q : fmt_xch2_q;
  wire fmt_tx1_play = (TX1_BCID_AGE == 1) ? fmt_play1_q : fmt_play2_q;
  wire [SMP_BCID_W-1:0] fmt_tx0_bcid = (TX0_BCID_AGE == 1) ? fmt_bcid1_q : fmt_bcid2_q;

  // MULTIPLICITIES AND USED LINKS
  wire [SMP_MULT_VEC_W-1:0] fmt_mult;
  wire [SMP_NL-1:0] fmt_used;

  generate
    if (MULT_HOLD) begin : g_mult_hold
      reg [SMP_MULT_VEC_W-1:0] mult_q;

      always @(posedge clk_sys) begin
        if (tim_run && (tim_phase == MULT_LOAD_PHASE)) mult_q <= mlt_count_q;
      end

      assign fmt_mult = mult_q;
    end else begin : g_mult_direct
      assign fmt_mult = mlt_count_q;
    end

    if (USED_HOLD) begin : g_used_hold
      reg [SMP_NL-1:0] used_q;

      always @(posedge clk_sys) begin
        if (tim_run && (tim_phase == USED_LOAD_PHASE)) used_q <= dec_used_q;
      end

      assign fmt_used = used_q;
    end else begin : g_used_direct
      assign fmt_used = dec_used_q;
    end
  endgenerate

  wire [2*SMP_TX_W-1:0] fmt_used_words = {{(2 * SMP_TX_W - SMP_NL) {1'b0}}, fmt_used};

  // NUMBER OF CANDIDATES
  reg [4:0] fmt_count;
  integer pos;

  always @* begin
    fmt_count = 5'd0;
    for (pos = 0; pos < SMP_NUM_OUT; pos = pos + 1) begin
      fmt_count = fmt_count + {4'd0, |srt_top_rec_q[REC_W*pos+SMP_REC_PT_LSB+:SMP_PT_W]};
    end
  end

  // WORD MULTIPLEXERS
  reg [SMP_TX_W-1:0] fmt_tx0_word;
  reg [SMP_TX_W-1:0] fmt_tx1_word;
  reg [7:0] fmt_crc0_q;
  reg [7:0] fmt_crc1_q;
  integer w;

  always @* begin
    fmt_tx0_word = {SMP_TX_W{1'b0}};
    for (w = 0; w < SMP_NUM_OUT / 2; w = w + 1) begin
      fmt_tx0_word = fmt_tx0_word |
          ({SMP_TX_W{fmt_word[w]}} & {smp_cand_field(srt_top_rec_q[REC_W*(2*w+1)+:REC_W]),
                                      smp_cand_field(srt_top_rec_q[REC_W*2*w+:REC_W])});
    end
    fmt_tx0_word = fmt_tx0_word | ({SMP_TX_W{fmt_word[TX0_INFO_WORD]}} &
        {{(SMP_TX_W - INFO_COUNT_LSB - 5) {1'b0}}, fmt_count, fmt_tx0_bcid});
    fmt_tx0_word = fmt_tx0_word | ({SMP_TX_W{fmt_word[CRC_WORD]}} &
        {{(SMP_TX_W - 8) {1'b0}}, fmt_crc0_q});

    fmt_tx1_word = ({SMP_TX_W{fmt_word[TX1_MULT_WORD]}} &
        {fmt_tx1_bcid, {(TX1_BCID_LSB - SMP_TX1_PLAYBACK - 1) {1'b0}}, fmt_tx1_play, fmt_tx1_xch,
         fmt_mult}) |
        ({SMP_TX_W{fmt_word[TX1_USED_WORD]}} & fmt_used_words[SMP_TX_W-1:0]) |
        ({SMP_TX_W{fmt_word[TX1_USED_WORD+1]}} & fmt_used_words[SMP_TX_W+:SMP_TX_W]) |
        ({SMP_TX_W{fmt_word[CRC_WORD]}} & {{(SMP_TX_W - 8) {1'b0}}, fmt_crc1_q});
  end

  // FRAME CRC
  // Each word is folded in as it is loaded, so the CRC is complete when word
  // 10 is loaded. Word 0 starts from the initial value.
  always @(posedge clk_sys) begin
    fmt_crc0_q <= crc8_next(fmt_word[0] ? SMP_CRC_INIT : fmt_crc0_q, fmt_tx0_word);
    fmt_crc1_q <= crc8_next(fmt_word[0] ? SMP_CRC_INIT : fmt_crc1_q, fmt_tx1_word);
  end

  // OUTPUT REGISTERS
  // The TX ports come straight from these flops, with nothing after them.
  reg [SMP_TX_W-1:0] fmt_tx0_q;
  reg [SMP_TX_W-1:0] fmt_tx1_q;
  reg fmt_sof_q;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      fmt_tx0_q <= {SMP_TX_W{1'b0}};
      fmt_tx1_q <= {SMP_TX_W{1'b0}};
      fmt_sof_q <= 1'b0;
    end else begin
      fmt_tx0_q <= fmt_tx0_word;
      fmt_tx1_q <= fmt_tx1_word;
      fmt_sof_q <= fmt_word[0];
    end
  end

  assign tx0_data = fmt_tx0_q;
  assign tx1_data = fmt_tx1_q;
  assign tx0_sof  = fmt_sof_q;
  assign tx1_sof  = fmt_sof_q;

endmodule
