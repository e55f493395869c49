// Miter of the register file and its copy with mutant M066, proved equal by k-induction.
module smp_regs_m066_fv (
    input logic clk_sys,
    input logic rst_sys_n,
    input logic [15:0] apb_paddr,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [31:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    input logic [2:0] apb_pprot,
    input logic tim_run,
    input logic tim_strobe,
    input logic [3:0] tim_phase,
    input logic [11:0] tim_bc,
    input logic tim_bcr_phase_err,
    input logic tim_bcr_orbit_err,
    input logic [9*24-1:0] lnk_status,
    input logic [2*24-1:0] lnk_prbs_status,
    input logic [4*24-1:0] lnk_sticky,
    input logic [16*24-1:0] lnk_count,
    input logic [14*24-1:0] lnk_bcid,
    input logic [1:0] xch_bad,
    input logic [16:0] rbus_ovl_rdata,
    input logic [16:0] rbus_iso_rdata,
    input logic [31:0] rbus_xch_rdata,
    input logic [31:0] rbus_cal_rdata,
    input logic rbus_cal_refuse,
    input logic cal_irq,
    input logic [31:0] rbus_l1_rdata,
    input logic rbus_l1_refuse,
    input logic [3:0] l1_irq,
    input logic cal_cfg_wr,
    input logic [6:0] cal_cfg_link,
    input logic [3:0] cal_cfg_en,
    input logic cal_cfg_mask,
    input logic [2:0] cal_cfg_wr_delay,
    input logic [2:0] cal_cfg_rd_offset,
    input logic [11:0] cal_cfg_bcid_ofs,
    input logic [23:0] cal_active,
    input logic rate_ack,
    input logic [31:0] rbus_rate_rdata,
    input logic rbus_rate_refuse,
    input logic [1:0] rate_irq,
    input logic spy_ack,
    input logic [31:0] rbus_spy_rdata,
    input logic rbus_spy_refuse,
    input logic spy_irq
);

  localparam int OUT_W = 32 + 1 + 1 + 1 + 4 + 5 * 12 + 4 + 5 * 24 + 2 * 3 * 24 + 12 * 24 + 4 +
      3 * 24 + 4 * 24 + 24 + 1 + 1 + 10 + 17 + 3 + 10 + 32 + 32 + 1 + 1 + 1 + 2 + 4;

  // RESET
  // The proof starts from reset, as the chip does, and reset is free later.
  logic started_r = 1'b0;
  always_ff @(posedge clk_sys) started_r <= 1'b1;

  wire rst_n = rst_sys_n && started_r;
  wire [OUT_W-1:0] gold_out;
  wire [OUT_W-1:0] mutant_out;

  // BOTH COPIES
  `define SMP_M066_COPY(MODULE, INSTANCE, OUT) \
  MODULE #( \
      .NUM_BARREL(8), \
      .NUM_ENDCAP(16), \
      .OVL_PAIRS (2), \
      .ISO_PAIRS (2), \
      .ISO_SELF  (2) \
  ) INSTANCE ( \
      .clk_sys           (clk_sys), \
      .rst_sys_n         (rst_n), \
      .apb_paddr         (apb_paddr), \
      .apb_psel          (apb_psel), \
      .apb_penable       (apb_penable), \
      .apb_pwrite        (apb_pwrite), \
      .apb_pwdata        (apb_pwdata), \
      .apb_pstrb         (apb_pstrb), \
      .apb_pprot         (apb_pprot), \
      .apb_prdata        (OUT[31:0]), \
      .apb_pready        (OUT[32]), \
      .apb_pslverr       (OUT[33]), \
      .irq               (OUT[34]), \
      .cfg_phase_adj     (OUT[38:35]), \
      .cfg_orbit_len     (OUT[50:39]), \
      .cfg_bc_load       (OUT[62:51]), \
      .cfg_trig_age      (OUT[74:63]), \
      .cfg_xing_trig_age (OUT[86:75]), \
      .cfg_xing_orbit_len(OUT[98:87]), \
      .cfg_lock_loss     (OUT[102:99]), \
      .cfg_mask          (OUT[126:103]), \
      .cfg_auto          (OUT[150:127]), \
      .cfg_prbs          (OUT[174:151]), \
      .cfg_prbs15        (OUT[198:175]), \
      .cfg_admit         (OUT[222:199]), \
      .cfg_wr_delay      (OUT[294:223]), \
      .cfg_rd_offset     (OUT[366:295]), \
      .cfg_bcid_ofs      (OUT[654:367]), \
      .cfg_iso_pt_min    (OUT[658:655]), \
      .cfg_xch_en        (OUT[961:960]), \
      .reg_align_req     (OUT[682:659]), \
      .reg_snap_req      (OUT[706:683]), \
      .reg_cnt_clr       (OUT[730:707]), \
      .reg_sticky_clr    (OUT[826:731]), \
      .reg_prbs_clr      (OUT[850:827]), \
      .tim_run           (tim_run), \
      .tim_strobe        (tim_strobe), \
      .tim_phase         (tim_phase), \
      .tim_bc            (tim_bc), \
      .tim_bcr_phase_err (tim_bcr_phase_err), \
      .tim_bcr_orbit_err (tim_bcr_orbit_err), \
      .lnk_status        (lnk_status), \
      .lnk_prbs_status   (lnk_prbs_status), \
      .lnk_sticky        (lnk_sticky), \
      .lnk_count         (lnk_count), \
      .lnk_bcid          (lnk_bcid), \
      .xch_bad           (xch_bad), \
      .rbus_ovl_wr       (OUT[851]), \
      .rbus_iso_wr       (OUT[852]), \
      .rbus_ovl_addr     (OUT[862:853]), \
      .rbus_ovl_wdata    (OUT[879:863]), \
      .rbus_ovl_wstrb    (OUT[882:880]), \
      .rbus_ovl_rdata    (rbus_ovl_rdata), \
      .rbus_iso_rdata    (rbus_iso_rdata), \
      .rbus_xch_wr       (OUT[959]), \
      .rbus_xch_rdata    (rbus_xch_rdata), \
      .rbus_addr         (OUT[892:883]), \
      .rbus_wdata        (OUT[924:893]), \
      .rbus_wmask        (OUT[956:925]), \
      .rbus_cal_wr       (OUT[957]), \
      .rbus_cal_rdata    (rbus_cal_rdata), \
      .rbus_cal_refuse   (rbus_cal_refuse), \
      .cal_irq           (cal_irq), \
      .rbus_l1_wr        (OUT[958]), \
      .rbus_l1_rdata     (rbus_l1_rdata), \
      .rbus_l1_refuse    (rbus_l1_refuse), \
      .l1_irq            (l1_irq), \
      .cal_cfg_wr        (cal_cfg_wr), \
      .cal_cfg_link      (cal_cfg_link), \
      .cal_cfg_en        (cal_cfg_en), \
      .cal_cfg_mask      (cal_cfg_mask), \
      .cal_cfg_wr_delay  (cal_cfg_wr_delay), \
      .cal_cfg_rd_offset (cal_cfg_rd_offset), \
      .cal_cfg_bcid_ofs  (cal_cfg_bcid_ofs), \
      .cal_active        (cal_active), \
      .rbus_write        (OUT[962]), \
      .rbus_rate_req     (OUT[963]), \
      .rate_ack          (rate_ack), \
      .rbus_rate_rdata   (rbus_rate_rdata), \
      .rbus_rate_refuse  (rbus_rate_refuse), \
      .rate_irq          (rate_irq), \
      .rbus_spy_req      (OUT[964]), \
      .rbus_spy_win      (OUT[965]), \
      .spy_ack           (spy_ack), \
      .rbus_spy_rdata    (rbus_spy_rdata), \
      .rbus_spy_refuse   (rbus_spy_refuse), \
      .spy_irq           (spy_irq) \
  );

  `SMP_M066_COPY(smp_regs, u_gold, gold_out)
  `SMP_M066_COPY(smp_regs_m066, u_mutant, mutant_out)

  // STATE OF THE TWO COPIES
  // Registers other than sel_iso_r. Every register of the unit has a reset,
  // so the copies need no assumption on their power-up values.
  `define SMP_M066_STATE(u) { \
      u.apb_taken_r, u.apb_ready_r, u.apb_slverr_r, u.apb_write_r, \
      u.apb_wdata_r, u.apb_strb_r, u.apb_addr_r, u.apb_prdata_r, \
      u.sel_glb_r, u.sel_lnk_r, u.sel_ovl_r, u.sel_xch_r, u.sel_cal_r, u.sel_l1_r, \
      u.sel_rate_r, u.sel_spy_r, u.sel_spy_win_r, \
      u.phase_adj_r, u.orbit_len_r, u.bc_load_r, u.trig_age_r, u.lock_loss_r, \
      u.iso_pt_min_r, u.irq_mask_r, u.prbs_time_snap_r, u.sticky_r, u.irq_r, \
      u.xch_en_r, u.xch_cnt_r, \
      u.trig_age_admit_r, u.xing_trig_age_r, u.xing_orbit_len_r, \
      u.lnk_mask_r, u.lnk_auto_r, u.lnk_prbs_r, u.lnk_prbs15_r, \
      u.lnk_wr_delay_r, u.lnk_rd_offset_r, u.lnk_bcid_ofs_r, u.lnk_admit_r, \
      u.cfg_write_r, u.prbs_xing_r, \
      u.g_cfg[0].ofs_sel_r, u.g_cfg[1].ofs_sel_r, u.g_cfg[2].ofs_sel_r, u.g_cfg[3].ofs_sel_r, \
      u.g_cfg[4].ofs_sel_r, u.g_cfg[5].ofs_sel_r, u.g_cfg[6].ofs_sel_r, u.g_cfg[7].ofs_sel_r, \
      u.g_cfg[8].ofs_sel_r, u.g_cfg[9].ofs_sel_r, u.g_cfg[10].ofs_sel_r, u.g_cfg[11].ofs_sel_r, \
      u.g_cfg[12].ofs_sel_r, u.g_cfg[13].ofs_sel_r, u.g_cfg[14].ofs_sel_r, u.g_cfg[15].ofs_sel_r, \
      u.g_cfg[16].ofs_sel_r, u.g_cfg[17].ofs_sel_r, u.g_cfg[18].ofs_sel_r, u.g_cfg[19].ofs_sel_r, \
      u.g_cfg[20].ofs_sel_r, u.g_cfg[21].ofs_sel_r, u.g_cfg[22].ofs_sel_r, u.g_cfg[23].ofs_sel_r \
  }

  // PROPERTIES
  // The selects differ only while no transfer is taken, which reloads them
  // from the address at the next edge. Table writes need a taken transfer,
  // and the read multiplexer is sampled only in its first access cycle.
  always_comb begin
    if (started_r) begin
      assert (gold_out == mutant_out);
      assert (`SMP_M066_STATE(u_gold) == `SMP_M066_STATE(u_mutant));
      assert (u_gold.sel_iso_r == u_mutant.sel_iso_r || !u_gold.apb_taken_r);
    end
  end

endmodule
