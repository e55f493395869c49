// Candidate multiplicities at the 15 pT thresholds, saturated at 7.
module smp_mult #(
    parameter integer NUM_BARREL = 32,
    parameter integer NUM_ENDCAP = 72
) (
    clk_sys,
    rst_sys_n,
    tim_phase,
    tim_run,
    dec_slice_rec_q,
    mlt_count_q
);

  `include "smp_defs.vh"
  `include "smp_build.vh"

  localparam integer KPS = SMP_KPS;
  localparam integer REC_W = SMP_REC_W;
  localparam [SMP_MULT_W-1:0] COUNT_MAX = {SMP_MULT_W{1'b1}};

  input clk_sys;
  input rst_sys_n;
  input [3:0] tim_phase;
  input tim_run;
  // Only the pT field of a record is counted.
  /* verilator lint_off UNUSEDSIGNAL */
  input [KPS*REC_W-1:0] dec_slice_rec_q;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [SMP_MULT_VEC_W-1:0] mlt_count_q;

  function [SMP_MULT_W-1:0] sat_add;
    input [SMP_MULT_W-1:0] a;
    input [SMP_MULT_W-1:0] b;
    reg [SMP_MULT_W:0] sum;
    begin
      sum = {1'b0, a} + {1'b0, b};
      sat_add = sum[SMP_MULT_W] ? COUNT_MAX : sum[SMP_MULT_W-1:0];
    end
  endfunction

  // Balanced tree of saturating adders, reduced in place.
  function [SMP_MULT_W-1:0] sat_count;
    input [KPS-1:0] bits;
    reg [SMP_MULT_W*KPS-1:0] node;
    integer n;
    integer width;
    begin
      for (n = 0; n < KPS; n = n + 1) begin
        node[SMP_MULT_W*n+:SMP_MULT_W] = {{(SMP_MULT_W - 1) {1'b0}}, bits[n]};
      end
      for (width = KPS; width > 1; width = (width + 1) / 2) begin
        for (n = 0; n < width / 2; n = n + 1) begin
          node[SMP_MULT_W*n+:SMP_MULT_W] =
              sat_add(node[SMP_MULT_W*2*n+:SMP_MULT_W], node[SMP_MULT_W*(2*n+1)+:SMP_MULT_W]);
        end
        if (width % 2 == 1) begin
          node[SMP_MULT_W*(width/2)+:SMP_MULT_W] = node[SMP_MULT_W*(width-1)+:SMP_MULT_W];
        end
      end
      sat_count = node[SMP_MULT_W-1:0];
    end
  endfunction

  // SCHEDULE
  // Slice k is presented in cycle SMP_SLICE_START + 1 + k. The enables are
  // registered one cycle ahead.
  localparam [3:0] FIRST_PHASE = SMP_SLICE_START[3:0];
  localparam [3:0] LAST_PHASE = FIRST_PHASE + 4'd3;

  reg mlt_first_q;  // slice 0
  reg mlt_acc_en_q;  // slices 0 to 2
  reg mlt_last_q;  // slice 3

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      mlt_first_q  <= 1'b0;
      mlt_acc_en_q <= 1'b0;
      mlt_last_q   <= 1'b0;
    end else begin
      mlt_first_q  <= tim_run && (tim_phase == FIRST_PHASE);
      mlt_acc_en_q <= tim_run && (tim_phase >= FIRST_PHASE) && (tim_phase < LAST_PHASE);
      mlt_last_q   <= tim_run && (tim_phase == LAST_PHASE);
    end
  end

  // SLICE COUNTS
  reg  [SMP_MULT_VEC_W-1:0] mlt_acc_q;
  wire [SMP_MULT_VEC_W-1:0] mlt_sum;

  genvar thr;
  generate
    for (thr = 1; thr <= SMP_NUM_THR; thr = thr + 1) begin : g_thr
      localparam [SMP_PT_W-1:0] PT_MIN = thr;
      reg [KPS-1:0] above;
      integer pos;

      always @* begin
        for (pos = 0; pos < KPS; pos = pos + 1) begin
          above[pos] = dec_slice_rec_q[REC_W*pos+SMP_REC_PT_LSB+:SMP_PT_W] >= PT_MIN;
        end
      end

      wire [SMP_MULT_W-1:0] count = sat_count(above);
      wire [SMP_MULT_W-1:0] acc = mlt_first_q ? {SMP_MULT_W{1'b0}} :
          mlt_acc_q[SMP_MULT_W*(thr-1)+:SMP_MULT_W];

      assign mlt_sum[SMP_MULT_W*(thr-1)+:SMP_MULT_W] = sat_add(count, acc);
    end
  endgenerate

  // ACCUMULATE
  always @(posedge clk_sys) begin
    if (mlt_acc_en_q) mlt_acc_q <= mlt_sum;
    if (mlt_last_q) mlt_count_q <= mlt_sum;
  end

endmodule
