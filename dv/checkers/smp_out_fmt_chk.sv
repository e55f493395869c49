module smp_out_fmt_chk #(
    parameter int TX_START = 22,  // cycle of word 0 after the strobe
    parameter int NL = 104,
    parameter int NCAND = 352
) (
    input logic        clk_sys,
    input logic        rst_sys_n,
    input logic        tim_run,
    input logic        tim_strobe,
    input logic [ 3:0] tim_phase,
    input logic [63:0] tx0_data,
    input logic        tx0_sof,
    input logic [63:0] tx1_data,
    input logic        tx1_sof
);

  localparam int XING = 11;
  localparam int USED_LOW = (NL < 64) ? NL : 64;  // used-link bits in word 1
  localparam int USED_HIGH = (NL > 64) ? NL - 64 : 0;  // and in word 2

  // FRAME SCHEDULE
  // Counted from the first strobe after reset: word 0 of the first frame
  // comes TX_START cycles later, then one word every cycle.
  logic seen_q;
  int unsigned age_q;  // cycles since the first strobe, saturating at TX_START
  int unsigned word_q;
  logic sending;

  assign sending = seen_q && (age_q >= TX_START);

  always_ff @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      seen_q <= 1'b0;
      age_q  <= 0;
      word_q <= 0;
    end else begin
      if (!seen_q && tim_strobe) begin
        seen_q <= 1'b1;
        age_q  <= 1;
      end else if (seen_q && age_q < TX_START) begin
        age_q <= age_q + 1;
      end
      if (sending) word_q <= (word_q == XING - 1) ? 0 : word_q + 1;
    end
  end

  // TIMING
  a_sof_schedule :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) tx0_sof == (sending && word_q == 0))
  else $error("tx0_sof off its schedule: sending %b, word %0d", sending, word_q);

  a_sof_both :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) tx1_sof == tx0_sof);

  a_sof_phase :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
                   tx0_sof |-> tim_run && tim_phase == 4'(TX_START % XING));

  a_sof_period :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) tx0_sof |-> ##XING tx0_sof);

  // IDLE
  // Zero outputs while the reset is asserted are checked by the testbench,
  // because sampling the reset here would use it as a data signal.
  a_idle_zero :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
                   !sending |-> tx0_data == '0 && tx1_data == '0 && !tx0_sof && !tx1_sof);

  // RESERVED BITS
  a_tx0_info_word :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
                   sending && word_q == 8 |-> tx0_data[63:17] == '0);

  a_tx0_zero_word :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
                   sending && word_q == 9 |-> tx0_data == '0);

  a_crc_word :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
                   sending && word_q == 10 |-> tx0_data[63:8] == '0 && tx1_data[63:8] == '0);

  a_tx1_mult_word :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
                   sending && word_q == 0 |-> tx1_data[51:48] == '0);

  a_tx1_used_low :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
                   sending && word_q == 1 |-> (tx1_data >> USED_LOW) == '0);

  a_tx1_used_high :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
                   sending && word_q == 2 |-> (tx1_data >> USED_HIGH) == '0);

  a_tx1_zero_words :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
                   sending && word_q >= 3 && word_q <= 9 |-> tx1_data == '0);

  // FIELDS OF THE CANDIDATE WORDS
  a_tx0_cand_words :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
                   sending && word_q <= 7 |->
                   tx0_data[63:58] == '0 && tx0_data[31:26] == '0 &&
                   int'(tx0_data[56:48]) < NCAND && int'(tx0_data[24:16]) < NCAND &&
                   (tx0_data[43:40] != 0 || tx0_data[63:32] == '0) &&
                   (tx0_data[11:8] != 0 || tx0_data[31:0] == '0));

endmodule
