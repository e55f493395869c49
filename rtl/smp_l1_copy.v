// Copy path of the level-1 pipeline: flip injection, decode and derandomizer write data.
module smp_l1_copy #(
    parameter integer XING_AW = 7,
    parameter integer MEM_W = 256,
    parameter integer COLS0 = 1,  // codewords of record word 0
    parameter integer COLS1 = 1,  // codewords of record word 1
    parameter integer PLAY_BIT = 227  // data bit of word 0 that holds the playback bit
) (
    clk_sys,
    rst_sys_n,
    l1_pm_rd,
    l1_pm_rd_xing,
    l1_pm_rd_step,
    l1_pm_rdata,
    l1_copy_slot,
    l1_inj_armed,
    l1_par_armed,
    l1_inj_bit,
    l1_inj_bit2,
    l1_inj_col,
    l1_inj_word,
    l1_inj_double,
    l1_inj_taken,
    l1_par_taken,
    l1_dm_wr,
    l1_dm_wr_addr,
    l1_dm_wdata,
    l1_ecc_corr_q,
    l1_ecc_unc_q,
    l1_ecc_xing_q,
    l1_ecc_word_q,
    l1_ecc_slot_q,
    l1_rec_play_q
);

  localparam integer COL_W = 256;
  localparam integer DATA_W = 247;
  localparam integer CHECK_W = COL_W - DATA_W;
  localparam integer COLS = MEM_W / COL_W;
  localparam integer PLAY_POS = (PLAY_BIT / DATA_W) * COL_W + PLAY_BIT % DATA_W;

  input clk_sys;
  input rst_sys_n;
  input l1_pm_rd;  // read of a written record issued in this cycle
  input [XING_AW-1:0] l1_pm_rd_xing;
  input [2:0] l1_pm_rd_step;  // {record, word}
  input [MEM_W-1:0] l1_pm_rdata;
  input [2:0] l1_copy_slot;
  input l1_inj_armed;
  input l1_par_armed;
  input [7:0] l1_inj_bit;
  input [7:0] l1_inj_bit2;
  input l1_inj_col;
  input l1_inj_word;
  input l1_inj_double;
  output l1_inj_taken;
  output l1_par_taken;
  output l1_dm_wr;
  output [5:0] l1_dm_wr_addr;
  output [MEM_W-1:0] l1_dm_wdata;
  output [COLS-1:0] l1_ecc_corr_q;
  output [COLS-1:0] l1_ecc_unc_q;
  output [XING_AW-1:0] l1_ecc_xing_q;
  output l1_ecc_word_q;
  output [2:0] l1_ecc_slot_q;
  output l1_rec_play_q;  // a word 0 with the playback bit set was written

  generate
    if ((MEM_W % COL_W) != 0 || COLS0 > COLS || COLS1 > COLS) begin : g_width_error
      $error("smp_l1_copy: codewords do not fit the memory word");
    end
  endgenerate

  // READ CYCLE
  reg l1_rd1_q;
  reg l1_take1_q;
  reg [2:0] l1_step1_q;
  reg [XING_AW-1:0] l1_xing1_q;

  assign l1_inj_taken = l1_pm_rd && l1_inj_armed && (l1_pm_rd_step[0] == l1_inj_word);

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      l1_rd1_q   <= 1'b0;
      l1_take1_q <= 1'b0;
    end else begin
      l1_rd1_q   <= l1_pm_rd;
      l1_take1_q <= l1_inj_taken;
    end
  end

  always @(posedge clk_sys) begin
    l1_step1_q <= l1_pm_rd_step;
    l1_xing1_q <= l1_pm_rd_xing;
  end

  // FLIP AND STAGE
  // The stage loads in every cycle. Its content is used only when the valid
  // bit beside it is set, which saves the load enable on MEM_W flops.
  wire [MEM_W-1:0] l1_flip;
  genvar k;

  generate
    for (k = 0; k < MEM_W; k = k + 1) begin : g_flip
      localparam integer COL = k / COL_W;
      localparam integer BIT_NUM = k % COL_W;
      localparam [7:0] BIT = BIT_NUM[7:0];
      assign l1_flip[k] = l1_take1_q && (l1_inj_col == (COL != 0)) &&
          ((l1_inj_bit == BIT) || (l1_inj_double && (l1_inj_bit2 == BIT)));
    end
  endgenerate

  reg l1_rd2_q;
  reg [2:0] l1_step2_q;
  reg [XING_AW-1:0] l1_xing2_q;
  reg [MEM_W-1:0] l1_cw_q;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) l1_rd2_q <= 1'b0;
    else l1_rd2_q <= l1_rd1_q;
  end

  always @(posedge clk_sys) begin
    l1_step2_q <= l1_step1_q;
    l1_xing2_q <= l1_xing1_q;
    l1_cw_q <= l1_pm_rdata ^ l1_flip;
  end

  // DECODE
  // The parity bit is the parity of the data as read, turned over when the
  // decoder flipped a data bit back. This keeps the parity tree off the end
  // of the correction.
  wire l1_word2 = l1_step2_q[0];
  wire [COLS-1:0] l1_corrected;
  wire [COLS-1:0] l1_uncorrectable;
  wire [COLS-1:0] l1_col_live;

  assign l1_par_taken = l1_rd2_q && l1_par_armed && (l1_word2 == l1_inj_word);

  generate
    for (k = 0; k < COLS; k = k + 1) begin : g_col
      wire [DATA_W-1:0] data_in = l1_cw_q[k*COL_W+:DATA_W];
      wire [DATA_W-1:0] data_out;
      wire corrected;
      wire uncorrectable;
      wire data_fixed = |(data_out ^ data_in);
      wire par_flip = l1_par_taken && (l1_inj_col == (k != 0));
      wire parity = (^data_in) ^ data_fixed ^ par_flip;

      smp_secded_dec #(
          .DATA_W (DATA_W),
          .CHECK_W(CHECK_W)
      ) u_dec (
          .dec_data_in      (data_in),
          .dec_check_in     (l1_cw_q[k*COL_W+DATA_W+:CHECK_W]),
          .dec_data_out     (data_out),
          .dec_corrected    (corrected),
          .dec_uncorrectable(uncorrectable)
      );

      assign l1_col_live[k] = l1_word2 ? (k < COLS1) : (k < COLS0);
      assign l1_corrected[k] = l1_rd2_q && l1_col_live[k] && corrected;
      assign l1_uncorrectable[k] = l1_rd2_q && l1_col_live[k] && uncorrectable;
      assign l1_dm_wdata[k*COL_W+:COL_W] = l1_col_live[k] ?
          {parity, {(CHECK_W - 1) {1'b0}}, data_out} : {COL_W{1'b0}};
    end
  endgenerate

  assign l1_dm_wr = l1_rd2_q;
  assign l1_dm_wr_addr = {l1_copy_slot, l1_step2_q};

  // ERROR REPORT
  reg [COLS-1:0] l1_corr3_q;
  reg [COLS-1:0] l1_unc3_q;
  reg l1_play3_q;
  reg [XING_AW-1:0] l1_xing3_q;
  reg l1_word3_q;
  reg [2:0] l1_slot3_q;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      l1_corr3_q <= {COLS{1'b0}};
      l1_unc3_q  <= {COLS{1'b0}};
      l1_play3_q <= 1'b0;
    end else begin
      l1_corr3_q <= l1_corrected;
      l1_unc3_q  <= l1_uncorrectable;
      l1_play3_q <= l1_rd2_q && !l1_word2 && l1_dm_wdata[PLAY_POS];
    end
  end

  always @(posedge clk_sys) begin
    l1_xing3_q <= l1_xing2_q;
    l1_word3_q <= l1_word2;
    l1_slot3_q <= l1_copy_slot;
  end

  assign l1_ecc_corr_q = l1_corr3_q;
  assign l1_ecc_unc_q  = l1_unc3_q;
  assign l1_ecc_xing_q = l1_xing3_q;
  assign l1_ecc_word_q = l1_word3_q;
  assign l1_ecc_slot_q = l1_slot3_q;
  assign l1_rec_play_q = l1_play3_q;

endmodule
