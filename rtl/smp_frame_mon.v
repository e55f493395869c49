// Frame monitor: CRC and BCID check of the slot read, frame_good, BCID latch, sticky flags and PRBS flag.
module smp_frame_mon #(
    parameter integer NUM_CAND = 2
) (
    input clk_sys,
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
    output fmn_frame_pass,
    output [2:0] fmn_err_evt,
    output [3:0] fmn_sticky,
    output [13:0] fmn_bcid,
    output fmn_prbs_unlocked
);

  `include "smp_defs.vh"
  `include "smp_regmap.vh"

  localparam integer NUM_BYTES = 2 * (NUM_CAND + 1);

  // CHECKS
  // Both run on the slot multiplexer output in cycle 0, with no register in
  // between.
  wire [ 7:0] fmn_crc;
  wire [11:0] fmn_frame_bcid = sbf_rd_flags[11:0];

  smp_crc8 #(
      .NUM_BYTES(NUM_BYTES),
      .POLY     (SMP_CRC_POLY),
      .INIT     (SMP_CRC_INIT)
  ) u_crc (
      .crc_data({sbf_rd_flags, sbf_rd_cand}),
      .crc_out (fmn_crc)
  );

  wire fmn_crc_ok = (fmn_crc == sbf_rd_crc);
  wire [12:0] fmn_bcid_sum = {1'b0, fmn_frame_bcid} + {1'b0, cfg_bcid_ofs};
  wire [12:0] fmn_bc_wrap = {1'b0, tim_bc} + {1'b0, cfg_orbit_len};
  wire fmn_bcid_ok = (fmn_bcid_sum == {1'b0, tim_bc}) || (fmn_bcid_sum == fmn_bc_wrap);
  wire fmn_frame_ok = fmn_crc_ok && !sbf_rd_err;

  // FRAME GOOD
  // Taken only while the link is up, so frames left in the slots of a link
  // that is down never pass. The exchange sender uses the check as it is
  // formed in cycle 0, before this register.
  reg fmn_frame_good_r;
  wire fmn_pass = fmn_frame_ok && fmn_bcid_ok && sbf_up;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      fmn_frame_good_r <= 1'b0;
    end else if (tim_strobe) begin
      fmn_frame_good_r <= fmn_pass;
    end
  end

  // STICKY FLAGS
  // A link reset that lands on the end-of-frame write just before the strobe
  // leaves a torn frame in the slot, and the system domain sees that reset
  // only two edges later. The check results are therefore held until the end
  // of cycle 2 and set the flags only if the link is still up then.
  localparam [3:0] FLAG_PHASE = 4'd2;

  reg [SMP_LNK_STK_W-1:0] fmn_sticky_r;
  reg [SMP_LNK_STK_RX:SMP_LNK_STK_CRC] fmn_check_q;
  wire [SMP_LNK_STK_RX:SMP_LNK_STK_CRC] fmn_check_evt;
  wire [SMP_LNK_STK_W-1:0] fmn_sticky_set;
  wire fmn_check = tim_strobe && sbf_up;
  wire fmn_flag_now = (tim_phase == FLAG_PHASE) && sbf_up;

  assign fmn_check_evt[SMP_LNK_STK_CRC] = fmn_check && !fmn_crc_ok;
  assign fmn_check_evt[SMP_LNK_STK_BCID] = fmn_check && fmn_frame_ok && !fmn_bcid_ok;
  assign fmn_check_evt[SMP_LNK_STK_RX] = fmn_check && sbf_rd_err;

  assign fmn_sticky_set[SMP_LNK_STK_RX:SMP_LNK_STK_CRC] = fmn_flag_now ? fmn_check_q : 3'b000;
  assign fmn_sticky_set[SMP_LNK_STK_DOWN] = sbf_down_set && !cfg_prbs;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      fmn_check_q  <= 3'b000;
      fmn_sticky_r <= {SMP_LNK_STK_W{1'b0}};
    end else begin
      if (tim_strobe) fmn_check_q <= fmn_check_evt;
      fmn_sticky_r <= (fmn_sticky_r & ~reg_sticky_clr) | fmn_sticky_set;
    end
  end

  // BCID LATCH
  // The latch does not capture in PRBS mode, and its FRAME_OK flop holds
  // PRBS_UNLOCKED then. VALID is cleared, so the stale value of the first
  // PRBS cycle is dropped and LNK_BCID reads 0 until the next capture.
  reg fmn_latch_valid_r;
  reg fmn_latch_ok_r;
  reg [11:0] fmn_latch_bcid_r;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      fmn_latch_valid_r <= 1'b0;
      fmn_latch_ok_r <= 1'b0;
      fmn_latch_bcid_r <= 12'd0;
    end else if (cfg_prbs) begin
      fmn_latch_valid_r <= 1'b0;
      fmn_latch_ok_r <= (fmn_latch_ok_r && !fmn_latch_valid_r && !reg_prbs_clr) || !sbf_prbs_lock;
    end else if (tim_strobe && tim_bcr_xing) begin
      fmn_latch_valid_r <= 1'b1;
      fmn_latch_ok_r <= fmn_frame_ok;
      fmn_latch_bcid_r <= fmn_frame_bcid;
    end
  end

  // OUTPUTS
  // The error events leave from the held check results in cycle 1, not from
  // the CRC in cycle 0, so that the calibration engine does not sit at the
  // end of the slot path.
  localparam [3:0] EVENT_PHASE = 4'd1;

  assign fmn_frame_good = fmn_frame_good_r;
  assign fmn_frame_pass = fmn_pass;
  assign fmn_err_evt = (tim_phase == EVENT_PHASE) ? fmn_check_q : 3'b000;
  assign fmn_sticky = fmn_sticky_r;
  assign fmn_bcid = fmn_latch_valid_r ? {1'b1, fmn_latch_ok_r, fmn_latch_bcid_r} : 14'd0;
  assign fmn_prbs_unlocked = cfg_prbs && !fmn_latch_valid_r && fmn_latch_ok_r;

endmodule
