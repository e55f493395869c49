// Muon trigger interface processor, top level.
module smp_top #(
    parameter integer NUM_BARREL = 32,
    parameter integer NUM_ENDCAP = 72
) (
    input wire clk_sys,
    input wire rst_sys_n,

    // SECTOR LINKS
    input wire [     NUM_BARREL+NUM_ENDCAP-1:0] lnk_clk,
    input wire [     NUM_BARREL+NUM_ENDCAP-1:0] lnk_rst_n,
    input wire [16*(NUM_BARREL+NUM_ENDCAP)-1:0] lnk_data,
    input wire [ 2*(NUM_BARREL+NUM_ENDCAP)-1:0] lnk_charisk,
    input wire [ 2*(NUM_BARREL+NUM_ENDCAP)-1:0] lnk_code_err,
    input wire [ 2*(NUM_BARREL+NUM_ENDCAP)-1:0] lnk_disp_err,

    // TTC
    input wire ttc_bcr,
    input wire ttc_ecr,
    input wire ttc_l1a,

    // APB4
    input  wire [15:0] apb_paddr,
    input  wire        apb_psel,
    input  wire        apb_penable,
    input  wire        apb_pwrite,
    input  wire [31:0] apb_pwdata,
    input  wire [ 3:0] apb_pstrb,
    input  wire [ 2:0] apb_pprot,
    output wire [31:0] apb_prdata,
    output wire        apb_pready,
    output wire        apb_pslverr,
    output wire        irq,

    // OUTPUT FRAMES
    output wire [63:0] tx0_data,
    output wire        tx0_sof,
    output wire [63:0] tx1_data,
    output wire        tx1_sof,

    // CANDIDATE EXCHANGE
    output wire [62:0] xl_tx_data,
    output wire [62:0] xu_tx_data,
    input  wire [62:0] xl_rx_data,
    input  wire [62:0] xu_rx_data,

    // READOUT
    output wire [63:0] ro_tdata,
    output wire        ro_tvalid,
    input  wire        ro_tready,
    output wire        ro_tlast,
    output wire        busy
);

  `include "smp_defs.vh"
  `include "smp_build.vh"

  // SYSTEM RESET
  wire sys_rst_n;

  smp_rst_sync u_sys_rst_sync (
      .clk      (clk_sys),
      .rst_n_in (rst_sys_n),
      .rst_n_out(sys_rst_n)
  );

  // CONFIGURATION
  wire [                      3:0] cfg_phase_adj;
  wire [                     11:0] cfg_orbit_len;
  wire [                     11:0] cfg_bc_load;
  wire [                     11:0] cfg_trig_age;
  wire [                     11:0] cfg_xing_trig_age;
  wire [                     11:0] cfg_xing_orbit_len;
  wire [                      3:0] cfg_lock_loss;
  wire [               SMP_NL-1:0] cfg_mask;
  wire [               SMP_NL-1:0] cfg_auto;
  wire [               SMP_NL-1:0] cfg_prbs;
  wire [               SMP_NL-1:0] cfg_prbs15;
  wire [               SMP_NL-1:0] cfg_admit;
  wire [             3*SMP_NL-1:0] cfg_wr_delay;
  wire [             3*SMP_NL-1:0] cfg_rd_offset;
  wire [            12*SMP_NL-1:0] cfg_bcid_ofs;
  wire [               SMP_NL-1:0] reg_align_req;
  wire [               SMP_NL-1:0] reg_snap_req;
  wire [               SMP_NL-1:0] reg_cnt_clr;
  wire [             4*SMP_NL-1:0] reg_sticky_clr;
  wire [               SMP_NL-1:0] reg_prbs_clr;
  wire [                      3:0] cfg_iso_pt_min;
  wire [         SMP_XCH_ENDS-1:0] cfg_xch_en;
  wire                             rbus_ovl_wr;
  wire                             rbus_iso_wr;
  wire                             rbus_xch_wr;
  wire [          SMP_RBUS_AW-1:0] rbus_ovl_addr;
  wire [      SMP_OVL_ENTRY_W-1:0] rbus_ovl_wdata;
  wire [                      2:0] rbus_ovl_wstrb;
  wire [      SMP_OVL_ENTRY_W-1:0] rbus_ovl_rdata;
  wire [      SMP_OVL_ENTRY_W-1:0] rbus_iso_rdata;
  wire [                     31:0] rbus_xch_rdata;
  wire [          SMP_RBUS_AW-1:0] rbus_addr;
  wire [                     31:0] rbus_wdata;
  wire [                     31:0] rbus_wmask;
  wire                             rbus_cal_wr;
  wire [                     31:0] rbus_cal_rdata;
  wire                             rbus_cal_refuse;
  wire                             rbus_l1_wr;
  wire [                     31:0] rbus_l1_rdata;
  wire                             rbus_l1_refuse;
  wire                             rbus_write;
  wire                             rbus_rate_req;
  wire                             rate_ack;
  wire [                     31:0] rbus_rate_rdata;
  wire                             rbus_rate_refuse;
  wire [                      1:0] rate_irq;

  // CALIBRATION
  wire                             cal_irq;
  wire                             cal_cfg_wr;
  wire [                      6:0] cal_cfg_link;
  wire [                      3:0] cal_cfg_en;
  wire                             cal_cfg_mask;
  wire [                      2:0] cal_cfg_wr_delay;
  wire [                      2:0] cal_cfg_rd_offset;
  wire [                     11:0] cal_cfg_bcid_ofs;
  wire [               SMP_NL-1:0] cal_align_req;
  wire [               SMP_NL-1:0] cal_active;

  // LEVEL-1 PIPELINE
  wire [                      3:0] l1_irq;

  // TIMING
  wire                             tim_run;
  wire [                      3:0] tim_phase;
  wire                             tim_strobe;
  wire                             tim_last;
  wire [                     11:0] tim_bc;
  wire                             tim_bcr_xing;
  wire                             tim_tick;
  wire                             tim_status_valid;
  wire [               SMP_NL-1:0] tim_align_pulse;
  wire [               SMP_NL-1:0] tim_align_start;
  wire [               SMP_NL-1:0] tim_align_pend;
  wire                             tim_bcr_phase_err;
  wire                             tim_bcr_orbit_err;
  wire                             tim_ecr;
  wire                             tim_l1a;

  // LINKS
  wire [               SMP_NL-1:0] lnk_align_req;
  wire [               SMP_NL-1:0] lnk_frame_good;
  wire [               SMP_NL-1:0] lnk_frame_pass;
  wire [             3*SMP_NL-1:0] lnk_err_evt;
  wire [               SMP_NL-1:0] lnk_up;
  wire [             9*SMP_NL-1:0] lnk_status;
  wire [             2*SMP_NL-1:0] lnk_prbs_status;
  wire [             4*SMP_NL-1:0] lnk_sticky;
  wire [            16*SMP_NL-1:0] lnk_count;
  wire [            14*SMP_NL-1:0] lnk_bcid;
  wire [        32*NUM_BARREL-1:0] lnk_rd_cand_b;
  wire [        64*NUM_ENDCAP-1:0] lnk_rd_cand_e;
  wire [               SMP_NL-1:0] lnk_ok;
  wire [               SMP_NL-1:0] dec_admit_q;

  // LINKS AS THE TRIGGER PATH SEES THEM
  wire [        32*NUM_BARREL-1:0] lnk_trig_cand_b;
  wire [        64*NUM_ENDCAP-1:0] lnk_trig_cand_e;
  wire [               SMP_NL-1:0] lnk_trig_frame_good;
  wire [               SMP_NL-1:0] lnk_trig_frame_pass;
  wire [               SMP_NL-1:0] lnk_trig_ok;

  // SNAPSHOT AND PLAYBACK
  wire                             rbus_spy_req;
  wire                             rbus_spy_win;
  wire                             spy_ack;
  wire [                     31:0] rbus_spy_rdata;
  wire                             rbus_spy_refuse;
  wire                             spy_irq;
  wire [       SMP_SPY_GROUPS-1:0] spy_play_q;
  wire [       SMP_SPY_GROUPS-1:0] spy_next_q;
  wire [                    511:0] spy_pat_q;
  wire [                      7:0] spy_valid_q;
  wire [                      7:0] spy_next_valid_q;
  wire                             spy_played_q;
  wire [         SMP_XCH_ENDS-1:0] spy_play_edge;
  wire                             spy_playback;

  // TRIGGER PATH
  wire [            SMP_NCAND-1:0] ovl_veto;
  wire [            SMP_NCAND-1:0] ovl_not_iso;
  wire [        SMP_XCH_NCAND-1:0] xch_veto;
  wire [        SMP_XCH_NCAND-1:0] xch_not_iso;
  wire [         SMP_XCH_ENDS-1:0] xch_used;
  wire [         SMP_XCH_ENDS-1:0] xch_played;
  wire [         SMP_XCH_ENDS-1:0] xch_bad;
  wire [    SMP_KPS*SMP_REC_W-1:0] dec_slice_rec_q;
  wire [              SMP_KPS-1:0] dec_slice_rem_q;
  wire [               SMP_NL-1:0] dec_used_q;
  wire [SMP_NUM_OUT*SMP_REC_W-1:0] srt_top_rec_q;
  wire [       SMP_MULT_VEC_W-1:0] mlt_count_q;

  // REGISTER FILE
  smp_regs #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP),
      .OVL_PAIRS (SMP_OVL_PAIRS),
      .ISO_PAIRS (SMP_ISO_PAIRS),
      .ISO_SELF  (SMP_ISO_SELF),
      .NBOUND    (SMP_NBOUND)
  ) u_regs (
      .clk_sys           (clk_sys),
      .rst_sys_n         (sys_rst_n),
      .apb_paddr         (apb_paddr),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_pprot         (apb_pprot),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .irq               (irq),
      .cfg_phase_adj     (cfg_phase_adj),
      .cfg_orbit_len     (cfg_orbit_len),
      .cfg_bc_load       (cfg_bc_load),
      .cfg_trig_age      (cfg_trig_age),
      .cfg_xing_trig_age (cfg_xing_trig_age),
      .cfg_xing_orbit_len(cfg_xing_orbit_len),
      .cfg_lock_loss     (cfg_lock_loss),
      .cfg_mask          (cfg_mask),
      .cfg_auto          (cfg_auto),
      .cfg_prbs          (cfg_prbs),
      .cfg_prbs15        (cfg_prbs15),
      .cfg_admit         (cfg_admit),
      .cfg_wr_delay      (cfg_wr_delay),
      .cfg_rd_offset     (cfg_rd_offset),
      .cfg_bcid_ofs      (cfg_bcid_ofs),
      .cfg_iso_pt_min    (cfg_iso_pt_min),
      .cfg_xch_en        (cfg_xch_en),
      .reg_align_req     (reg_align_req),
      .reg_snap_req      (reg_snap_req),
      .reg_cnt_clr       (reg_cnt_clr),
      .reg_sticky_clr    (reg_sticky_clr),
      .reg_prbs_clr      (reg_prbs_clr),
      .tim_run           (tim_run),
      .tim_strobe        (tim_strobe),
      .tim_phase         (tim_phase),
      .tim_bc            (tim_bc),
      .tim_bcr_phase_err (tim_bcr_phase_err),
      .tim_bcr_orbit_err (tim_bcr_orbit_err),
      .lnk_status        (lnk_status),
      .lnk_prbs_status   (lnk_prbs_status),
      .lnk_sticky        (lnk_sticky),
      .lnk_count         (lnk_count),
      .lnk_bcid          (lnk_bcid),
      .xch_bad           (xch_bad),
      .rbus_ovl_wr       (rbus_ovl_wr),
      .rbus_ovl_addr     (rbus_ovl_addr),
      .rbus_ovl_wdata    (rbus_ovl_wdata),
      .rbus_ovl_wstrb    (rbus_ovl_wstrb),
      .rbus_ovl_rdata    (rbus_ovl_rdata),
      .rbus_iso_wr       (rbus_iso_wr),
      .rbus_iso_rdata    (rbus_iso_rdata),
      .rbus_xch_wr       (rbus_xch_wr),
      .rbus_xch_rdata    (rbus_xch_rdata),
      .rbus_addr         (rbus_addr),
      .rbus_wdata        (rbus_wdata),
      .rbus_wmask        (rbus_wmask),
      .rbus_cal_wr       (rbus_cal_wr),
      .rbus_cal_rdata    (rbus_cal_rdata),
      .rbus_cal_refuse   (rbus_cal_refuse),
      .cal_irq           (cal_irq),
      .rbus_l1_wr        (rbus_l1_wr),
      .rbus_l1_rdata     (rbus_l1_rdata),
      .rbus_l1_refuse    (rbus_l1_refuse),
      .l1_irq            (l1_irq),
      .rbus_write        (rbus_write),
      .rbus_rate_req     (rbus_rate_req),
      .rate_ack          (rate_ack),
      .rbus_rate_rdata   (rbus_rate_rdata),
      .rbus_rate_refuse  (rbus_rate_refuse),
      .rate_irq          (rate_irq),
      .rbus_spy_req      (rbus_spy_req),
      .rbus_spy_win      (rbus_spy_win),
      .spy_ack           (spy_ack),
      .rbus_spy_rdata    (rbus_spy_rdata),
      .rbus_spy_refuse   (rbus_spy_refuse),
      .spy_irq           (spy_irq),
      .cal_cfg_wr        (cal_cfg_wr),
      .cal_cfg_link      (cal_cfg_link),
      .cal_cfg_en        (cal_cfg_en),
      .cal_cfg_mask      (cal_cfg_mask),
      .cal_cfg_wr_delay  (cal_cfg_wr_delay),
      .cal_cfg_rd_offset (cal_cfg_rd_offset),
      .cal_cfg_bcid_ofs  (cal_cfg_bcid_ofs),
      .cal_active        (cal_active)
  );

  // TIMING UNIT
  smp_timing #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP)
  ) u_timing (
      .clk_sys          (clk_sys),
      .rst_sys_n        (sys_rst_n),
      .ttc_bcr          (ttc_bcr),
      .ttc_ecr          (ttc_ecr),
      .ttc_l1a          (ttc_l1a),
      .cfg_phase_adj    (cfg_phase_adj),
      .cfg_orbit_len    (cfg_orbit_len),
      .cfg_bc_load      (cfg_bc_load),
      .tim_align_req    (reg_align_req | cal_align_req | (lnk_align_req & ~cal_active)),
      .tim_run          (tim_run),
      .tim_phase        (tim_phase),
      .tim_strobe       (tim_strobe),
      .tim_last         (tim_last),
      .tim_bc           (tim_bc),
      .tim_bcr_xing     (tim_bcr_xing),
      .tim_tick         (tim_tick),
      .tim_status_valid (tim_status_valid),
      .tim_align_pulse  (tim_align_pulse),
      .tim_align_start  (tim_align_start),
      .tim_align_pend   (tim_align_pend),
      .tim_bcr_phase_err(tim_bcr_phase_err),
      .tim_bcr_orbit_err(tim_bcr_orbit_err),
      .tim_ecr          (tim_ecr),
      .tim_l1a          (tim_l1a)
  );

  // LINK PATHS
  genvar link;
  generate
    for (link = 0; link < SMP_NL; link = link + 1) begin : g_link
      localparam integer LinkType = (link < NUM_BARREL) ? SMP_TYPE_BARREL : SMP_TYPE_ENDCAP;
      localparam integer NumWords = (link < NUM_BARREL) ? SMP_CAND_BARREL : SMP_CAND_ENDCAP;
      localparam integer Group = link / SMP_SPY_LINKS;
      localparam integer Member = link % SMP_SPY_LINKS;
      wire [16*NumWords-1:0] rd_cand;
      wire [16*NumWords-1:0] trig_cand;
      wire play = spy_play_q[Group];
      wire play_next = spy_next_q[Group];

      smp_link #(
          .LINK_TYPE(LinkType)
      ) u_link (
          .lnk_clk         (lnk_clk[link]),
          .lnk_rst_n       (lnk_rst_n[link]),
          .lnk_data        (lnk_data[16*link+:16]),
          .lnk_charisk     (lnk_charisk[2*link+:2]),
          .lnk_code_err    (lnk_code_err[2*link+:2]),
          .lnk_disp_err    (lnk_disp_err[2*link+:2]),
          .clk_sys         (clk_sys),
          .rst_sys_n       (sys_rst_n),
          .tim_run         (tim_run),
          .tim_strobe      (tim_strobe),
          .tim_last        (tim_last),
          .tim_phase       (tim_phase),
          .tim_bc          (tim_bc),
          .tim_bcr_xing    (tim_bcr_xing),
          .tim_tick        (tim_tick),
          .tim_status_valid(tim_status_valid),
          .tim_align_pulse (tim_align_pulse[link]),
          .tim_align_start (tim_align_start[link]),
          .tim_align_pend  (tim_align_pend[link]),
          .cfg_wr_delay    (cfg_wr_delay[3*link+:3]),
          .cfg_rd_offset   (cfg_rd_offset[3*link+:3]),
          .cfg_bcid_ofs    (cfg_bcid_ofs[12*link+:12]),
          .cfg_orbit_len   (cfg_xing_orbit_len),
          .cfg_lock_loss   (cfg_lock_loss),
          .cfg_auto        (cfg_auto[link]),
          .cfg_prbs        (cfg_prbs[link]),
          .cfg_prbs15      (cfg_prbs15[link]),
          .reg_snap_req    (reg_snap_req[link]),
          .reg_cnt_clr     (reg_cnt_clr[link]),
          .reg_sticky_clr  (reg_sticky_clr[4*link+:4]),
          .reg_prbs_clr    (reg_prbs_clr[link]),
          .lnk_align_req   (lnk_align_req[link]),
          .lnk_rd_cand     (rd_cand),
          .lnk_frame_good  (lnk_frame_good[link]),
          .lnk_frame_pass  (lnk_frame_pass[link]),
          .lnk_err_evt     (lnk_err_evt[3*link+:3]),
          .lnk_up          (lnk_up[link]),
          .lnk_status      (lnk_status[9*link+:9]),
          .lnk_prbs_status (lnk_prbs_status[2*link+:2]),
          .lnk_sticky      (lnk_sticky[4*link+:4]),
          .lnk_count       (lnk_count[16*link+:16]),
          .lnk_bcid        (lnk_bcid[14*link+:14])
      );

      // PLAYBACK SUBSTITUTION
      // The pattern replaces the slot read after the monitor has taken it,
      // with one AND-OR per bit. Its selects are registers that hold for
      // the whole crossing, so the slot path gains one gate and no select
      // logic.
      assign trig_cand = ({16 * NumWords{~play}} & rd_cand) |
          ({16 * NumWords{play}} & spy_pat_q[64*Member+:16*NumWords]);
      assign lnk_trig_frame_good[link] = (~play & lnk_frame_good[link]) |
          (play & spy_valid_q[Member]);
      assign lnk_trig_frame_pass[link] = (~play & lnk_frame_pass[link]) |
          (play & spy_valid_q[Member]);
      assign lnk_trig_ok[link] = (~play_next & lnk_ok[link]) | (play_next & spy_next_valid_q[Member]);

      if (link < NUM_BARREL) begin : g_barrel
        assign lnk_rd_cand_b[32*link+:32]   = rd_cand;
        assign lnk_trig_cand_b[32*link+:32] = trig_cand;
      end else begin : g_endcap
        assign lnk_rd_cand_e[64*(link-NUM_BARREL)+:64]   = rd_cand;
        assign lnk_trig_cand_e[64*(link-NUM_BARREL)+:64] = trig_cand;
      end
    end
  endgenerate

  // The decoder samples admission once per crossing. A link under calibration
  // is never admitted.
  assign lnk_ok = lnk_up & cfg_admit & ~cal_active;

  // The engine notes at take-up whether a link is in use, to restore it on a
  // failure.
  wire [SMP_NL-1:0] lnk_in_use = lnk_up & cfg_admit;

  // SNAPSHOT AND PLAYBACK MEMORY
  // The unit records the real slot reads and frame checks of its group.
  smp_spy #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP)
  ) u_spy (
      .clk_sys         (clk_sys),
      .rst_sys_n       (sys_rst_n),
      .tim_run         (tim_run),
      .tim_phase       (tim_phase),
      .tim_bc          (tim_bc),
      .cfg_bc_load     (cfg_bc_load),
      .lnk_rd_cand_b   (lnk_rd_cand_b),
      .lnk_rd_cand_e   (lnk_rd_cand_e),
      .lnk_frame_good  (lnk_frame_good),
      .dec_admit_q     (dec_admit_q),
      .rbus_addr       (rbus_addr),
      .rbus_wdata      (rbus_wdata),
      .rbus_wmask      (rbus_wmask),
      .rbus_write      (rbus_write),
      .rbus_spy_req    (rbus_spy_req),
      .rbus_spy_win    (rbus_spy_win),
      .spy_ack         (spy_ack),
      .rbus_spy_rdata  (rbus_spy_rdata),
      .rbus_spy_refuse (rbus_spy_refuse),
      .spy_irq         (spy_irq),
      .spy_play_q      (spy_play_q),
      .spy_next_q      (spy_next_q),
      .spy_pat_q       (spy_pat_q),
      .spy_valid_q     (spy_valid_q),
      .spy_next_valid_q(spy_next_valid_q),
      .spy_played_q    (spy_played_q)
  );

  // An end sends its word as played when a group that holds one of its edge
  // links is played.
  assign spy_play_edge[0] = spy_play_q[SMP_XCH_LINK_L0/SMP_SPY_LINKS] |
      spy_play_q[SMP_XCH_LINK_L1/SMP_SPY_LINKS] | spy_play_q[SMP_XCH_LINK_L2/SMP_SPY_LINKS] |
      spy_play_q[SMP_XCH_LINK_L3/SMP_SPY_LINKS];
  assign spy_play_edge[1] = spy_play_q[SMP_XCH_LINK_U0/SMP_SPY_LINKS] |
      spy_play_q[SMP_XCH_LINK_U1/SMP_SPY_LINKS] | spy_play_q[SMP_XCH_LINK_U2/SMP_SPY_LINKS] |
      spy_play_q[SMP_XCH_LINK_U3/SMP_SPY_LINKS];

  // A crossing carries played data when it was played here or when a word
  // that the exchange used was played on the neighbour. xch_played is set
  // only for a used word. Both hold from cycle 4 to cycle 10.
  assign spy_playback = spy_played_q | (|xch_played);

  // CALIBRATION ENGINE
  smp_calib #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP)
  ) u_calib (
      .clk_sys          (clk_sys),
      .rst_sys_n        (sys_rst_n),
      .tim_run          (tim_run),
      .tim_strobe       (tim_strobe),
      .tim_last         (tim_last),
      .tim_phase        (tim_phase),
      .tim_bc           (tim_bc),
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

  // OVERLAP REMOVAL AND ISOLATION
  smp_overlap #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP),
      .OVL_PAIRS (SMP_OVL_PAIRS),
      .ISO_PAIRS (SMP_ISO_PAIRS),
      .ISO_SELF  (SMP_ISO_SELF)
  ) u_overlap (
      .clk_sys       (clk_sys),
      .rst_sys_n     (sys_rst_n),
      .tim_phase     (tim_phase),
      .tim_run       (tim_run),
      .lnk_rd_cand_b (lnk_trig_cand_b),
      .lnk_rd_cand_e (lnk_trig_cand_e),
      .dec_admit_q   (dec_admit_q),
      .lnk_frame_good(lnk_trig_frame_good),
      .cfg_iso_pt_min(cfg_iso_pt_min),
      .ovl_veto      (ovl_veto),
      .ovl_not_iso   (ovl_not_iso),
      .apb_paddr     (apb_paddr[SMP_RBUS_AW+1:2]),
      .rbus_ovl_wr   (rbus_ovl_wr),
      .rbus_iso_wr   (rbus_iso_wr),
      .rbus_ovl_addr (rbus_ovl_addr),
      .rbus_ovl_wdata(rbus_ovl_wdata),
      .rbus_ovl_wstrb(rbus_ovl_wstrb),
      .rbus_ovl_rdata(rbus_ovl_rdata),
      .rbus_iso_rdata(rbus_iso_rdata)
  );

  // CANDIDATE EXCHANGE
  smp_xchg #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP)
  ) u_xchg (
      .clk_sys       (clk_sys),
      .rst_sys_n     (sys_rst_n),
      .tim_run       (tim_run),
      .tim_phase     (tim_phase),
      .tim_bc        (tim_bc),
      .cfg_trig_age  (cfg_xing_trig_age),
      .cfg_orbit_len (cfg_xing_orbit_len),
      .lnk_rd_cand_b (lnk_trig_cand_b),
      .lnk_rd_cand_e (lnk_trig_cand_e),
      .dec_admit_q   (dec_admit_q),
      .lnk_frame_pass(lnk_trig_frame_pass),
      .cfg_iso_pt_min(cfg_iso_pt_min),
      .cfg_xch_en    (cfg_xch_en),
      .spy_play_edge (spy_play_edge),
      .apb_paddr     (apb_paddr[SMP_RBUS_AW+1:2]),
      .rbus_xch_wr   (rbus_xch_wr),
      .rbus_ovl_addr (rbus_ovl_addr),
      .rbus_ovl_wdata(rbus_ovl_wdata),
      .rbus_ovl_wstrb(rbus_ovl_wstrb),
      .rbus_xch_rdata(rbus_xch_rdata),
      .xl_tx_data    (xl_tx_data),
      .xu_tx_data    (xu_tx_data),
      .xl_rx_data    (xl_rx_data),
      .xu_rx_data    (xu_rx_data),
      .xch_veto      (xch_veto),
      .xch_not_iso   (xch_not_iso),
      .xch_used      (xch_used),
      .xch_played    (xch_played),
      .xch_bad       (xch_bad)
  );

  // CANDIDATE DECODER
  smp_cand_dec #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP)
  ) u_cand_dec (
      .clk_sys        (clk_sys),
      .rst_sys_n      (sys_rst_n),
      .tim_phase      (tim_phase),
      .tim_run        (tim_run),
      .lnk_rd_cand_b  (lnk_trig_cand_b),
      .lnk_rd_cand_e  (lnk_trig_cand_e),
      .lnk_ok         (lnk_trig_ok),
      .lnk_frame_good (lnk_trig_frame_good),
      .ovl_veto       (ovl_veto),
      .ovl_not_iso    (ovl_not_iso),
      .xch_veto       (xch_veto),
      .xch_not_iso    (xch_not_iso),
      .dec_admit_q    (dec_admit_q),
      .dec_slice_rec_q(dec_slice_rec_q),
      .dec_slice_rem_q(dec_slice_rem_q),
      .dec_used_q     (dec_used_q)
  );

  // SORTER
  smp_sort #(
      .KPS        (SMP_KPS),
      .NOUT       (SMP_NUM_OUT),
      .REC_W      (SMP_REC_W),
      .KEY_W      (SMP_KEY_W),
      .SLICE_START(SMP_SLICE_START)
  ) u_sort (
      .clk_sys        (clk_sys),
      .rst_sys_n      (sys_rst_n),
      .tim_phase      (tim_phase),
      .dec_slice_rec_q(dec_slice_rec_q),
      .srt_top_rec_q  (srt_top_rec_q)
  );

  // MULTIPLICITY
  smp_mult #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP)
  ) u_mult (
      .clk_sys        (clk_sys),
      .rst_sys_n      (sys_rst_n),
      .tim_phase      (tim_phase),
      .tim_run        (tim_run),
      .dec_slice_rec_q(dec_slice_rec_q),
      .mlt_count_q    (mlt_count_q)
  );

  // OUTPUT FRAMES
  smp_out_fmt #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP)
  ) u_out_fmt (
      .clk_sys      (clk_sys),
      .rst_sys_n    (sys_rst_n),
      .tim_run      (tim_run),
      .tim_strobe   (tim_strobe),
      .tim_phase    (tim_phase),
      .tim_bc       (tim_bc),
      .cfg_trig_age (cfg_xing_trig_age),
      .cfg_orbit_len(cfg_xing_orbit_len),
      .srt_top_rec_q(srt_top_rec_q),
      .mlt_count_q  (mlt_count_q),
      .dec_used_q   (dec_used_q),
      .xch_used     (xch_used),
      .spy_playback (spy_playback),
      .tx0_data     (tx0_data),
      .tx0_sof      (tx0_sof),
      .tx1_data     (tx1_data),
      .tx1_sof      (tx1_sof)
  );

  // RATE COUNTERS
  smp_rate #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP)
  ) u_rate (
      .clk_sys         (clk_sys),
      .rst_sys_n       (sys_rst_n),
      .tim_run         (tim_run),
      .tim_phase       (tim_phase),
      .tim_bc          (tim_bc),
      .cfg_bc_load     (cfg_bc_load),
      .dec_slice_rec_q (dec_slice_rec_q),
      .dec_slice_rem_q (dec_slice_rem_q),
      .mlt_count_q     (mlt_count_q),
      .xch_used        (xch_used),
      .rbus_addr       (rbus_addr),
      .rbus_wdata      (rbus_wdata),
      .rbus_wmask      (rbus_wmask),
      .rbus_write      (rbus_write),
      .rbus_rate_req   (rbus_rate_req),
      .rate_ack        (rate_ack),
      .rbus_rate_rdata (rbus_rate_rdata),
      .rbus_rate_refuse(rbus_rate_refuse),
      .rate_irq        (rate_irq)
  );

  // LEVEL-1 PIPELINE AND READOUT
  smp_l1 #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP)
  ) u_l1 (
      .clk_sys       (clk_sys),
      .rst_sys_n     (sys_rst_n),
      .tim_run       (tim_run),
      .tim_strobe    (tim_strobe),
      .tim_last      (tim_last),
      .tim_phase     (tim_phase),
      .tim_bc        (tim_bc),
      .tim_l1a       (tim_l1a),
      .tim_ecr       (tim_ecr),
      .cfg_orbit_len (cfg_xing_orbit_len),
      .cfg_trig_age  (cfg_xing_trig_age),
      .srt_top_rec_q (srt_top_rec_q),
      .mlt_count_q   (mlt_count_q),
      .dec_used_q    (dec_used_q),
      .xch_used      (xch_used),
      .spy_playback  (spy_playback),
      .rbus_addr     (rbus_addr),
      .rbus_wdata    (rbus_wdata),
      .rbus_wmask    (rbus_wmask),
      .rbus_l1_wr    (rbus_l1_wr),
      .rbus_l1_rdata (rbus_l1_rdata),
      .rbus_l1_refuse(rbus_l1_refuse),
      .l1_irq        (l1_irq),
      .ro_tdata      (ro_tdata),
      .ro_tvalid     (ro_tvalid),
      .ro_tready     (ro_tready),
      .ro_tlast      (ro_tlast),
      .busy          (busy)
  );

endmodule
