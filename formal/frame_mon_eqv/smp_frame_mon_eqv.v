// Frame monitor with the system reset asserted in the first cycle, for the
// equivalence proofs of its mutants.
module smp_frame_mon_eqv #(
    parameter integer NUM_CAND = 2
) (
    input clk,
    input rst_sys_n,
    input tim_strobe,
    input [3:0] tim_phase,
    input [11:0] tim_bc,
    input tim_bcr_xing,
    input [11:0] cfg_bcid_ofs,
    input [11:0] cfg_orbit_len,
    input cfg_prbs,
    input [3:0] reg_sticky_clr,
    input reg_prbs_clr,
    input [16*NUM_CAND-1:0] sbf_rd_cand,
    input [15:0] sbf_rd_flags,
    input [7:0] sbf_rd_crc,
    input sbf_rd_err,
    input sbf_up,
    input sbf_down_set,
    input sbf_prbs_lock,
    output fmn_frame_good,
    output [2:0] fmn_err_evt,
    output [3:0] fmn_sticky,
    output [13:0] fmn_bcid,
    output fmn_prbs_unlocked
);

  // The proof starts from reset, as the chip does. The initial value holds
  // only in the proof, and both designs get the same one.
  reg started_r = 1'b0;

  always @(posedge clk) started_r <= 1'b1;

  smp_frame_mon #(
      .NUM_CAND(NUM_CAND)
  ) u_mon (
      .clk_sys          (clk),
      .rst_sys_n        (rst_sys_n && started_r),
      .tim_strobe       (tim_strobe),
      .tim_phase        (tim_phase),
      .tim_bc           (tim_bc),
      .tim_bcr_xing     (tim_bcr_xing),
      .cfg_bcid_ofs     (cfg_bcid_ofs),
      .cfg_orbit_len    (cfg_orbit_len),
      .cfg_prbs         (cfg_prbs),
      .reg_sticky_clr   (reg_sticky_clr),
      .reg_prbs_clr     (reg_prbs_clr),
      .sbf_rd_cand      (sbf_rd_cand),
      .sbf_rd_flags     (sbf_rd_flags),
      .sbf_rd_crc       (sbf_rd_crc),
      .sbf_rd_err       (sbf_rd_err),
      .sbf_up           (sbf_up),
      .sbf_down_set     (sbf_down_set),
      .sbf_prbs_lock    (sbf_prbs_lock),
      .fmn_frame_good   (fmn_frame_good),
      .fmn_err_evt      (fmn_err_evt),
      .fmn_sticky       (fmn_sticky),
      .fmn_bcid         (fmn_bcid),
      .fmn_prbs_unlocked(fmn_prbs_unlocked)
  );

endmodule
