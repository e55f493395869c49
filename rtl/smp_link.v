// Per-link path: receiver, synchronization buffer and frame monitor of one link.
module smp_link #(
    parameter integer LINK_TYPE = 0
) (
    input lnk_clk,
    input lnk_rst_n,
    input [15:0] lnk_data,
    input [1:0] lnk_charisk,
    input [1:0] lnk_code_err,
    input [1:0] lnk_disp_err,
    input clk_sys,
    input rst_sys_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The link path keys on the strobe and on tim_last, which already carry
    // the run state. It stays in the common unit interface.
    input tim_run,
    /* verilator lint_on UNUSEDSIGNAL */
    input [3:0] tim_phase,
    input tim_strobe,
    input tim_last,
    input [11:0] tim_bc,
    input tim_bcr_xing,
    input tim_tick,
    input tim_status_valid,
    input tim_align_pulse,
    input tim_align_start,
    input tim_align_pend,
    input [2:0] cfg_wr_delay,
    input [2:0] cfg_rd_offset,
    input [11:0] cfg_bcid_ofs,
    input [11:0] cfg_orbit_len,
    input [3:0] cfg_lock_loss,
    input cfg_auto,
    input cfg_prbs,
    input cfg_prbs15,
    input reg_snap_req,
    input reg_cnt_clr,
    input [3:0] reg_sticky_clr,
    input reg_prbs_clr,
    output lnk_align_req,
    output [((LINK_TYPE != 0) ? 64 : 32)-1:0] lnk_rd_cand,
    output lnk_frame_good,
    output lnk_frame_pass,  // frame check of cycle 0, not registered
    output [2:0] lnk_err_evt,
    output lnk_up,
    output [8:0] lnk_status,
    output [1:0] lnk_prbs_status,  // PRBS_UNLOCKED, PRBS_LOCK
    output [3:0] lnk_sticky,
    output [15:0] lnk_count,
    output [13:0] lnk_bcid
);

  localparam integer NUM_CAND = (LINK_TYPE != 0) ? 4 : 2;

  wire lrx_rst_n;
  wire lrx_live;
  wire [15:0] lrx_word;
  wire lrx_locked;
  wire lrx_prbs_lock;
  wire lrx_eof_pos;
  wire lrx_eof_ok;
  wire [NUM_CAND:0] lrx_field_en;
  wire lrx_frame_err;
  wire lrx_snap_ack;
  wire sbf_snap_req_t;
  wire sbf_clear_req_t;
  wire [15:0] sbf_rd_flags;
  wire [7:0] sbf_rd_crc;
  wire sbf_rd_err;
  wire sbf_down_set;
  wire sbf_prbs_lock;
  wire fmn_prbs_unlocked;

  // RECEIVER
  smp_link_rx #(
      .NUM_CAND(NUM_CAND)
  ) u_rx (
      .lnk_clk        (lnk_clk),
      .lnk_rst_n      (lnk_rst_n),
      .rst_sys_n      (rst_sys_n),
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
      .lrx_count_hold (lnk_count)
  );

  // SYNCHRONIZATION BUFFER
  smp_sync_buf #(
      .NUM_CAND(NUM_CAND)
  ) u_sbuf (
      .lnk_clk         (lnk_clk),
      .lrx_rst_n       (lrx_rst_n),
      .lrx_live        (lrx_live),
      .lrx_word        (lrx_word),
      .lrx_locked      (lrx_locked),
      .lrx_prbs_lock   (lrx_prbs_lock),
      .lrx_eof_pos     (lrx_eof_pos),
      .lrx_eof_ok      (lrx_eof_ok),
      .lrx_field_en    (lrx_field_en),
      .lrx_frame_err   (lrx_frame_err),
      .lrx_snap_ack    (lrx_snap_ack),
      .cfg_wr_delay    (cfg_wr_delay),
      .clk_sys         (clk_sys),
      .rst_sys_n       (rst_sys_n),
      .tim_last        (tim_last),
      .tim_tick        (tim_tick),
      .tim_status_valid(tim_status_valid),
      .tim_align_pulse (tim_align_pulse),
      .tim_align_start (tim_align_start),
      .tim_align_pend  (tim_align_pend),
      .cfg_rd_offset   (cfg_rd_offset),
      .cfg_auto        (cfg_auto),
      .cfg_prbs        (cfg_prbs),
      .reg_snap_req    (reg_snap_req),
      .reg_cnt_clr     (reg_cnt_clr),
      .sbf_snap_req_t  (sbf_snap_req_t),
      .sbf_clear_req_t (sbf_clear_req_t),
      .sbf_rd_cand     (lnk_rd_cand),
      .sbf_rd_flags    (sbf_rd_flags),
      .sbf_rd_crc      (sbf_rd_crc),
      .sbf_rd_err      (sbf_rd_err),
      .sbf_up          (lnk_up),
      .sbf_down_set    (sbf_down_set),
      .sbf_status      (lnk_status),
      .sbf_prbs_lock   (sbf_prbs_lock),
      .sbf_align_req   (lnk_align_req)
  );

  // FRAME MONITOR
  smp_frame_mon #(
      .NUM_CAND(NUM_CAND)
  ) u_mon (
      .clk_sys          (clk_sys),
      .rst_sys_n        (rst_sys_n),
      .tim_strobe       (tim_strobe),
      .tim_phase        (tim_phase),
      .tim_bc           (tim_bc),
      .tim_bcr_xing     (tim_bcr_xing),
      .cfg_bcid_ofs     (cfg_bcid_ofs),
      .cfg_orbit_len    (cfg_orbit_len),
      .cfg_prbs         (cfg_prbs),
      .reg_sticky_clr   (reg_sticky_clr),
      .reg_prbs_clr     (reg_prbs_clr),
      .sbf_rd_cand      (lnk_rd_cand),
      .sbf_rd_flags     (sbf_rd_flags),
      .sbf_rd_crc       (sbf_rd_crc),
      .sbf_rd_err       (sbf_rd_err),
      .sbf_up           (lnk_up),
      .sbf_down_set     (sbf_down_set),
      .sbf_prbs_lock    (sbf_prbs_lock),
      .fmn_frame_good   (lnk_frame_good),
      .fmn_frame_pass   (lnk_frame_pass),
      .fmn_err_evt      (lnk_err_evt),
      .fmn_sticky       (lnk_sticky),
      .fmn_bcid         (lnk_bcid),
      .fmn_prbs_unlocked(fmn_prbs_unlocked)
  );

  assign lnk_prbs_status = {fmn_prbs_unlocked, sbf_prbs_lock};

endmodule
