// Record stage stand-in for the proof: pipeline read data is free, so no record content is trusted.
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

  input clk_sys;
  input tim_run;
  input [3:0] tim_phase;
  input [SMP_BCID_W-1:0] tim_bc;
  input [SMP_BCID_W-1:0] cfg_trig_age;
  input [SMP_BCID_W-1:0] cfg_orbit_len;
  input [SMP_NUM_OUT*SMP_REC_W-1:0] srt_top_rec_q;
  input [SMP_MULT_VEC_W-1:0] mlt_count_q;
  input [SMP_NL-1:0] dec_used_q;
  input [SMP_XCH_ENDS-1:0] xch_used;
  input spy_playback;
  input l1_on_q;
  input [XING_AW-1:0] l1_xing_q;
  input l1_pm_rd;
  input [XING_AW:0] l1_pm_rd_addr;
  output [MEM_W-1:0] l1_pm_rdata;

  (* anyseq *) wire [MEM_W-1:0] free_data;

  assign l1_pm_rdata = free_data;

endmodule
