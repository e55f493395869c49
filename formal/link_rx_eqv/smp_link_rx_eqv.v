// Receiver with both resets asserted in the first cycle, for the equivalence proof.
module smp_link_rx_eqv #(
    parameter integer NUM_CAND = 2
) (
    input clk,
    input lnk_rst_n,
    input rst_sys_n,
    input [15:0] lnk_data,
    input [1:0] lnk_charisk,
    input [1:0] lnk_code_err,
    input [1:0] lnk_disp_err,
    input [3:0] cfg_lock_loss,
    input cfg_prbs,
    input cfg_prbs15,
    input sbf_snap_req_t,
    input sbf_clear_req_t,
    output lrx_rst_n,
    output lrx_live,
    output [15:0] lrx_word,
    output lrx_locked,
    output lrx_prbs_lock,
    output lrx_eof_pos,
    output lrx_eof_ok,
    output [NUM_CAND:0] lrx_field_en,
    output lrx_frame_err,
    output lrx_snap_ack,
    output [15:0] lrx_count_hold
);

  // The proof starts from reset, as the chip does. The initial value holds
  // only in the proof, and both designs get the same one.
  reg started_r = 1'b0;

  always @(posedge clk) started_r <= 1'b1;

  smp_link_rx #(
      .NUM_CAND(NUM_CAND)
  ) u_rx (
      .lnk_clk        (clk),
      .lnk_rst_n      (lnk_rst_n && started_r),
      .rst_sys_n      (rst_sys_n && started_r),
      .lnk_data       (lnk_data),
      .lnk_charisk    (lnk_charisk),
      .lnk_code_err   (lnk_code_err),
      .lnk_disp_err   (lnk_disp_err),
      .cfg_lock_loss  (cfg_lock_loss),
      .cfg_prbs       (cfg_prbs),
      .cfg_prbs15     (cfg_prbs15),
      .sbf_snap_req_t (sbf_snap_req_t),
      .sbf_clear_req_t(sbf_clear_req_t),
      .lrx_rst_n      (lrx_rst_n),
      .lrx_live       (lrx_live),
      .lrx_word       (lrx_word),
      .lrx_locked     (lrx_locked),
      .lrx_prbs_lock  (lrx_prbs_lock),
      .lrx_eof_pos    (lrx_eof_pos),
      .lrx_eof_ok     (lrx_eof_ok),
      .lrx_field_en   (lrx_field_en),
      .lrx_frame_err  (lrx_frame_err),
      .lrx_snap_ack   (lrx_snap_ack),
      .lrx_count_hold (lrx_count_hold)
  );

endmodule
