// Two-link calibration engine with its reset asserted in the first cycle, for the equivalence proof.
module smp_calib_eqv (
    input clk_sys,
    input rst_sys_n,
    input tim_run,
    input tim_strobe,
    input [3:0] tim_phase,
    input [11:0] tim_bc,
    input tim_last,
    input tim_bcr_xing,
    input tim_bcr_phase_err,
    input [11:0] cfg_orbit_len,
    input [11:0] cfg_bc_load,
    input [11:0] cfg_trig_age,
    input [17:0] lnk_status,
    input [27:0] lnk_bcid,
    input [5:0] lnk_err_evt,
    input [1:0] cfg_mask,
    input [5:0] cfg_wr_delay,
    input [5:0] cfg_rd_offset,
    input [23:0] cfg_bcid_ofs,
    input [1:0] lnk_in_use,
    input [9:0] rbus_addr,
    input [31:0] rbus_wdata,
    input [31:0] rbus_wmask,
    input rbus_cal_wr,
    output [31:0] rbus_cal_rdata,
    output rbus_cal_refuse,
    output cal_irq,
    output cal_cfg_wr,
    output [6:0] cal_cfg_link,
    output [3:0] cal_cfg_en,
    output cal_cfg_mask,
    output [2:0] cal_cfg_wr_delay,
    output [2:0] cal_cfg_rd_offset,
    output [11:0] cal_cfg_bcid_ofs,
    output [1:0] cal_align_req,
    output [1:0] cal_active
);

  // The proof starts from reset, as the chip does. The initial value holds
  // only in the proof, and both designs get the same one.
  reg started_r = 1'b0;

  always @(posedge clk_sys) started_r <= 1'b1;

  smp_calib #(
      .NUM_BARREL(1),
      .NUM_ENDCAP(1)
  ) u_calib (
      .clk_sys          (clk_sys),
      .rst_sys_n        (rst_sys_n && started_r),
      .tim_run          (tim_run),
      .tim_strobe       (tim_strobe),
      .tim_phase        (tim_phase),
      .tim_bc           (tim_bc),
      .tim_last         (tim_last),
      .tim_bcr_xing     (tim_bcr_xing),
      .tim_bcr_phase_err(tim_bcr_phase_err),
      .cfg_orbit_len    (cfg_orbit_len),
      .cfg_bc_load      (cfg_bc_load),
      .cfg_trig_age     (cfg_trig_age),
      .lnk_status       (lnk_status),
      .lnk_bcid         (lnk_bcid),
      .lnk_err_evt      (lnk_err_evt),
      .cfg_mask         (cfg_mask),
      .cfg_wr_delay     (cfg_wr_delay),
      .cfg_rd_offset    (cfg_rd_offset),
      .cfg_bcid_ofs     (cfg_bcid_ofs),
      .lnk_in_use       (lnk_in_use),
      .rbus_addr        (rbus_addr),
      .rbus_wdata       (rbus_wdata),
      .rbus_wmask       (rbus_wmask),
      .rbus_cal_wr      (rbus_cal_wr),
      .rbus_cal_rdata   (rbus_cal_rdata),
      .rbus_cal_refuse  (rbus_cal_refuse),
      .cal_irq          (cal_irq),
      .cal_cfg_wr       (cal_cfg_wr),
      .cal_cfg_link     (cal_cfg_link),
      .cal_cfg_en       (cal_cfg_en),
      .cal_cfg_mask     (cal_cfg_mask),
      .cal_cfg_wr_delay (cal_cfg_wr_delay),
      .cal_cfg_rd_offset(cal_cfg_rd_offset),
      .cal_cfg_bcid_ofs (cal_cfg_bcid_ofs),
      .cal_align_req    (cal_align_req),
      .cal_active       (cal_active)
  );

endmodule
