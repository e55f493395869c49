// APB4 register file with global and per-link configuration, status and commands.
module smp_regs #(
    parameter integer NUM_BARREL = 8,
    parameter integer NUM_ENDCAP = 16,
    parameter integer OVL_PAIRS = 2,
    parameter integer ISO_PAIRS = 2,
    parameter integer ISO_SELF = 2,
    parameter integer NBOUND = NUM_BARREL + 2 * NUM_ENDCAP
) (
    input clk_sys,
    input rst_sys_n,

    // APB4
    input [15:0] apb_paddr,
    input apb_psel,
    input apb_penable,
    input apb_pwrite,
    input [31:0] apb_pwdata,
    input [3:0] apb_pstrb,
    input [2:0] apb_pprot,
    output [31:0] apb_prdata,
    output apb_pready,
    output apb_pslverr,
    output irq,

    // Configuration
    output [3:0] cfg_phase_adj,
    output [11:0] cfg_orbit_len,
    output [11:0] cfg_bc_load,
    output [11:0] cfg_trig_age,
    output [11:0] cfg_xing_trig_age,
    output [11:0] cfg_xing_orbit_len,
    output [3:0] cfg_lock_loss,
    output [NUM_BARREL+NUM_ENDCAP-1:0] cfg_mask,
    output [NUM_BARREL+NUM_ENDCAP-1:0] cfg_auto,
    output [NUM_BARREL+NUM_ENDCAP-1:0] cfg_prbs,
    output [NUM_BARREL+NUM_ENDCAP-1:0] cfg_prbs15,
    output [NUM_BARREL+NUM_ENDCAP-1:0] cfg_admit,
    output [3*(NUM_BARREL+NUM_ENDCAP)-1:0] cfg_wr_delay,
    output [3*(NUM_BARREL+NUM_ENDCAP)-1:0] cfg_rd_offset,
    output [12*(NUM_BARREL+NUM_ENDCAP)-1:0] cfg_bcid_ofs,
    output [3:0] cfg_iso_pt_min,
    output [1:0] cfg_xch_en,  // XU_EN, XL_EN

    // Commands
    output [NUM_BARREL+NUM_ENDCAP-1:0] reg_align_req,
    output [NUM_BARREL+NUM_ENDCAP-1:0] reg_snap_req,
    output [NUM_BARREL+NUM_ENDCAP-1:0] reg_cnt_clr,
    output [4*(NUM_BARREL+NUM_ENDCAP)-1:0] reg_sticky_clr,
    output [NUM_BARREL+NUM_ENDCAP-1:0] reg_prbs_clr,

    // Status
    input tim_run,
    input tim_strobe,
    input [3:0] tim_phase,
    input [11:0] tim_bc,
    input tim_bcr_phase_err,
    input tim_bcr_orbit_err,
    input [9*(NUM_BARREL+NUM_ENDCAP)-1:0] lnk_status,
    input [2*(NUM_BARREL+NUM_ENDCAP)-1:0] lnk_prbs_status,  // PRBS_UNLOCKED, PRBS_LOCK
    input [4*(NUM_BARREL+NUM_ENDCAP)-1:0] lnk_sticky,
    input [16*(NUM_BARREL+NUM_ENDCAP)-1:0] lnk_count,
    input [14*(NUM_BARREL+NUM_ENDCAP)-1:0] lnk_bcid,
    input [1:0] xch_bad,  // bad exchange word, upper and lower end

    // Overlap, isolation and cross-chip table bus
    output rbus_ovl_wr,
    output rbus_iso_wr,
    output rbus_xch_wr,
    output [9:0] rbus_ovl_addr,
    output [16:0] rbus_ovl_wdata,
    output [2:0] rbus_ovl_wstrb,
    input [16:0] rbus_ovl_rdata,
    input [16:0] rbus_iso_rdata,
    input [31:0] rbus_xch_rdata,

    // Unit register bus, shared address, data and byte mask
    output [9:0] rbus_addr,
    output [31:0] rbus_wdata,
    output [31:0] rbus_wmask,
    output rbus_cal_wr,
    input [31:0] rbus_cal_rdata,
    input rbus_cal_refuse,
    input cal_irq,
    output rbus_l1_wr,
    input [31:0] rbus_l1_rdata,
    input rbus_l1_refuse,
    input [3:0] l1_irq,  // L1_STICKY bits 3:0

    // Units that may hold a transfer: the request stays high until the unit
    // acknowledges it, and the transfer acts in the acknowledging cycle
    output rbus_write,
    output rbus_rate_req,
    input rate_ack,
    input [31:0] rbus_rate_rdata,
    input rbus_rate_refuse,
    input [1:0] rate_irq,  // RATE_STICKY bits 1:0
    output rbus_spy_req,
    output rbus_spy_win,  // the transfer is to the memory window
    input spy_ack,
    input [31:0] rbus_spy_rdata,
    input rbus_spy_refuse,
    input spy_irq,  // SPY_STICKY.DONE

    // Calibration results into the per-link configuration
    input cal_cfg_wr,
    input [6:0] cal_cfg_link,
    input [3:0] cal_cfg_en,  // MASK, WR_DELAY, RD_OFFSET, BCID_OFS
    input cal_cfg_mask,
    input [2:0] cal_cfg_wr_delay,
    input [2:0] cal_cfg_rd_offset,
    input [11:0] cal_cfg_bcid_ofs,
    input [NUM_BARREL+NUM_ENDCAP-1:0] cal_active
);

  `include "smp_defs.vh"
  `include "smp_build.vh"
  `include "smp_regmap.vh"

  localparam integer LINK_SLOTS = 128;  // links the address map has room for
  localparam integer CFG_W = 22;  // MASK, AUTO, WR_DELAY, RD_OFFSET, BCID_OFS, PRBS, PRBS15
  localparam integer STATUS_W = 9;
  localparam integer PRBS_ST_W = 2;
  localparam integer COUNT_W = 16;
  localparam integer BCID_W = 14;
  localparam integer OVL_ENTRIES = NBOUND * OVL_PAIRS;
  localparam integer ISO_ENTRIES = NBOUND * ISO_PAIRS;
  localparam integer SELF_ENTRIES = 2 * ISO_SELF;  // barrel entries, then endcap
  localparam [3:0] MAX_PHASE_ADJ = SMP_PHASE_LAST[3:0];
  localparam [7:0] LINK_LIMIT = SMP_NL[7:0];
  localparam [10:0] OVL_LIMIT = OVL_ENTRIES[10:0];
  localparam [10:0] ISO_LIMIT = ISO_ENTRIES[10:0];
  localparam [15:0] SELF_OFFSET = SMP_ISO_SELF_BASE - SMP_ISO_BASE;
  localparam [10:0] SELF_FIRST = {1'b0, SELF_OFFSET[11:2]};  // word address in the region
  localparam [10:0] SELF_LIMIT = SELF_FIRST + SELF_ENTRIES[10:0];
  localparam integer XCH_OVL_ENTRIES = 8 * OVL_PAIRS;  // four edge boundaries at each end
  localparam integer XCH_ISO_ENTRIES = 8 * ISO_PAIRS;
  localparam [15:0] XCH_OVL_OFFSET = SMP_XCH_OVL_BASE - SMP_ISO_BASE;
  localparam [15:0] XCH_ISO_OFFSET = SMP_XCH_ISO_BASE - SMP_ISO_BASE;
  localparam [10:0] XCH_OVL_FIRST = {1'b0, XCH_OVL_OFFSET[11:2]};
  localparam [10:0] XCH_OVL_LIMIT = XCH_OVL_FIRST + XCH_OVL_ENTRIES[10:0];
  localparam [10:0] XCH_ISO_FIRST = {1'b0, XCH_ISO_OFFSET[11:2]};
  localparam [10:0] XCH_ISO_LIMIT = XCH_ISO_FIRST + XCH_ISO_ENTRIES[10:0];

  // BUILD and BUILD2 fields
  localparam integer BUILD_NB_LSB = 0;
  localparam integer BUILD_NE_LSB = 8;
  localparam integer BUILD_PAIRS_LSB = 16;
  localparam integer BUILD_ISO_PAIRS_LSB = 24;
  localparam integer BUILD_ISO_SELF_LSB = 28;
  localparam integer BUILD2_NBOUND_LSB = 0;
  localparam integer BUILD2_TX_START_LSB = 16;

  // Address regions, from the upper address bits
  localparam [3:0] REGION_LINK = SMP_LINK_BASE[15:12];
  localparam [3:0] REGION_OVL = SMP_OVL_BASE[15:12];
  localparam [3:0] REGION_ISO = SMP_ISO_BASE[15:12];
  localparam [3:0] REGION_CAL = SMP_CAL_BASE[15:12];
  localparam [3:0] REGION_L1 = SMP_L1_BASE[15:12];
  localparam [3:0] REGION_RATE = SMP_RATE_BASE[15:12];
  localparam [3:0] REGION_SPY = SMP_SPY_BASE[15:12];
  localparam [3:0] REGION_SPY_MEM = SMP_SPY_MEM_BASE[15:12];

  // Fields of a calibration result write
  localparam integer CAL_EN_MASK = 0;
  localparam integer CAL_EN_DELAY = 1;
  localparam integer CAL_EN_OFFSET = 2;
  localparam integer CAL_EN_BCID_OFS = 3;

  // Registers inside a region, word addresses
  localparam [4:0] A_ID = SMP_REG_ID[6:2];
  localparam [4:0] A_BUILD = SMP_REG_BUILD[6:2];
  localparam [4:0] A_BUILD2 = SMP_REG_BUILD2[6:2];
  localparam [4:0] A_TIM_CFG = SMP_REG_TIM_CFG[6:2];
  localparam [4:0] A_ORBIT_LEN = SMP_REG_ORBIT_LEN[6:2];
  localparam [4:0] A_BC_LOAD = SMP_REG_BC_LOAD[6:2];
  localparam [4:0] A_TRIG_AGE = SMP_REG_TRIG_AGE[6:2];
  localparam [4:0] A_LINK_CFG = SMP_REG_LINK_CFG[6:2];
  localparam [4:0] A_TIM_STATUS = SMP_REG_TIM_STATUS[6:2];
  localparam [4:0] A_CMD = SMP_REG_CMD[6:2];
  localparam [4:0] A_STICKY = SMP_REG_STICKY[6:2];
  localparam [4:0] A_IRQ_MASK = SMP_REG_IRQ_MASK[6:2];
  localparam [4:0] A_IRQ_STATUS = SMP_REG_IRQ_STATUS[6:2];
  localparam [4:0] A_PRBS_TIME_LO = SMP_REG_PRBS_TIME_LO[6:2];
  localparam [4:0] A_PRBS_TIME_HI = SMP_REG_PRBS_TIME_HI[6:2];
  localparam [4:0] A_ISO_PT_MIN = SMP_REG_ISO_PT_MIN[6:2];
  localparam [4:0] A_XCH_CFG = SMP_REG_XCH_CFG[6:2];
  localparam [4:0] A_XCH_CNT = SMP_REG_XCH_CNT[6:2];
  localparam [2:0] A_LINK_UP = SMP_REG_LINK_UP[6:4];  // four words each
  localparam [2:0] A_LINK_FLAGGED = SMP_REG_LINK_FLAGGED[6:4];
  localparam [2:0] A_LNK_CFG = SMP_LNK_CFG[4:2];
  localparam [2:0] A_LNK_CMD = SMP_LNK_CMD[4:2];
  localparam [2:0] A_LNK_STATUS = SMP_LNK_STATUS[4:2];
  localparam [2:0] A_LNK_STICKY = SMP_LNK_STICKY[4:2];
  localparam [2:0] A_LNK_COUNT = SMP_LNK_COUNT[4:2];
  localparam [2:0] A_LNK_BCID = SMP_LNK_BCID[4:2];

  // APB TRANSFER
  // Address, direction and write data are taken in the setup phase, so the
  // decode and the wide read multiplexers start from registers. A transfer
  // acts in its first access cycle and completes in the second, so PREADY,
  // PSLVERR and PRDATA all leave from registers. A transfer whose setup phase
  // fell into reset is taken in its first access cycle after the release and
  // completes two cycles later. A transfer to the rate or the spy unit acts
  // in the access cycle in which the unit acknowledges it.
  reg apb_taken_r;  // setup of the current transfer registered
  reg apb_ready_r;  // acted in the last cycle, completes in this one
  reg apb_slverr_r;
  reg apb_write_r;
  reg [31:0] apb_wdata_r;
  reg [3:0] apb_strb_r;
  reg [9:0] apb_addr_r;  // word address inside the region
  reg sel_glb_r;
  reg sel_lnk_r;
  reg sel_ovl_r;
  reg sel_iso_r;
  reg sel_xch_r;
  reg sel_cal_r;
  reg sel_l1_r;
  reg sel_rate_r;
  reg sel_spy_r;
  reg sel_spy_win_r;
  reg [31:0] apb_prdata_r;

  wire addr_glb = apb_paddr[15:7] == 9'd0;
  wire addr_lnk = apb_paddr[15:12] == REGION_LINK && {1'b0, apb_paddr[11:5]} < LINK_LIMIT;
  wire addr_ovl = apb_paddr[15:12] == REGION_OVL && {1'b0, apb_paddr[11:2]} < OVL_LIMIT;
  wire addr_iso = apb_paddr[15:12] == REGION_ISO && ({1'b0, apb_paddr[11:2]} < ISO_LIMIT ||
      ({1'b0, apb_paddr[11:2]} >= SELF_FIRST && {1'b0, apb_paddr[11:2]} < SELF_LIMIT));
  wire addr_xch = apb_paddr[15:12] == REGION_ISO &&
      (({1'b0, apb_paddr[11:2]} >= XCH_OVL_FIRST && {1'b0, apb_paddr[11:2]} < XCH_OVL_LIMIT) ||
      ({1'b0, apb_paddr[11:2]} >= XCH_ISO_FIRST && {1'b0, apb_paddr[11:2]} < XCH_ISO_LIMIT));
  wire addr_cal = apb_paddr[15:12] == REGION_CAL;
  wire addr_l1 = apb_paddr[15:12] == REGION_L1;
  wire addr_rate = apb_paddr[15:12] == REGION_RATE;
  wire addr_spy_win = apb_paddr[15:12] == REGION_SPY_MEM;
  wire addr_spy = apb_paddr[15:12] == REGION_SPY || addr_spy_win;

  wire apb_access = apb_psel & apb_penable & apb_taken_r;
  wire apb_wait = apb_access & ~apb_ready_r;  // not yet acted
  wire apb_act = apb_wait & (~sel_rate_r | rate_ack) & (~sel_spy_r | spy_ack);  // acts in this cycle
  wire apb_wr_act = apb_act & apb_write_r;
  wire apb_rd_act = apb_act & ~apb_write_r;

  // Only the rate and spy units hold a transfer, and every other write acts
  // in its first access cycle. Their strobes take apb_wait, so the late ack
  // of a holding unit reaches PREADY, PRDATA and PSLVERR only and never the
  // requests to the other units.
  wire apb_wr = apb_wait & apb_write_r;
  wire apb_done = apb_access & apb_ready_r;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      apb_taken_r <= 1'b0;
      apb_ready_r <= 1'b0;
      apb_write_r <= 1'b0;
      apb_wdata_r <= 32'd0;
      apb_strb_r <= 4'd0;
      apb_addr_r <= 10'd0;
      sel_glb_r <= 1'b0;
      sel_lnk_r <= 1'b0;
      sel_ovl_r <= 1'b0;
      sel_iso_r <= 1'b0;
      sel_xch_r <= 1'b0;
      sel_cal_r <= 1'b0;
      sel_l1_r <= 1'b0;
      sel_rate_r <= 1'b0;
      sel_spy_r <= 1'b0;
      sel_spy_win_r <= 1'b0;
    end else begin
      apb_taken_r <= apb_psel & ~apb_done;
      apb_ready_r <= apb_act;
      if (!apb_taken_r) begin
        apb_write_r <= apb_pwrite;
        apb_wdata_r <= apb_pwdata;
        apb_strb_r  <= apb_pstrb;
        apb_addr_r  <= apb_paddr[11:2];
        sel_glb_r   <= addr_glb;
        sel_lnk_r   <= addr_lnk;
        sel_ovl_r   <= addr_ovl;
        sel_iso_r   <= addr_iso;
        sel_xch_r   <= addr_xch;
        sel_cal_r   <= addr_cal;
        sel_l1_r    <= addr_l1;
        sel_rate_r  <= addr_rate;
        sel_spy_r   <= addr_spy;
        sel_spy_win_r <= addr_spy_win;
      end
    end
  end

  wire [4:0] glb_addr = apb_addr_r[4:0];
  wire [2:0] lnk_reg = apb_addr_r[2:0];
  wire [6:0] lnk_idx = apb_addr_r[9:3];
  wire [31:0] strb_mask = {
    {8{apb_strb_r[3]}}, {8{apb_strb_r[2]}}, {8{apb_strb_r[1]}}, {8{apb_strb_r[0]}}
  };

  // GLOBAL REGISTERS
  reg [3:0] phase_adj_r;
  reg [11:0] orbit_len_r;
  reg [11:0] bc_load_r;
  reg [11:0] trig_age_r;
  reg [3:0] lock_loss_r;
  reg [3:0] iso_pt_min_r;
  reg [SMP_IRQ_W-1:0] irq_mask_r;
  reg [47:0] prbs_time_snap_r;  // PRBS_TIME_HI and PRBS_TIME_LO
  reg [3:0] sticky_r;  // BCR_PHASE, BCR_ORBIT, XL_ERR, XU_ERR
  reg irq_r;
  reg [1:0] xch_en_r;  // XU_EN, XL_EN
  reg [31:0] xch_cnt_r;  // upper end 31:16, lower end 15:0

  // PER-LINK CONFIGURATION
  reg [SMP_NL-1:0] lnk_mask_r;
  reg [SMP_NL-1:0] lnk_auto_r;
  reg [SMP_NL-1:0] lnk_prbs_r;
  reg [SMP_NL-1:0] lnk_prbs15_r;
  reg [3*SMP_NL-1:0] lnk_wr_delay_r;
  reg [3*SMP_NL-1:0] lnk_rd_offset_r;
  reg [12*SMP_NL-1:0] lnk_bcid_ofs_r;
  reg [SMP_NL-1:0] lnk_admit_r;

  // LINK SUMMARIES
  wire [LINK_SLOTS-1:0] link_up_all;
  wire [LINK_SLOTS-1:0] link_flagged_all;
  wire [LINK_SLOTS*CFG_W-1:0] cfg_all;
  wire [LINK_SLOTS*STATUS_W-1:0] status_all;
  wire [LINK_SLOTS*PRBS_ST_W-1:0] prbs_st_all;
  wire [LINK_SLOTS*SMP_LNK_STK_W-1:0] sticky_all;
  wire [LINK_SLOTS*COUNT_W-1:0] count_all;
  wire [LINK_SLOTS*BCID_W-1:0] bcid_all;
  reg [SMP_LNK_STK_W-1:0] sticky_any;

  genvar l;
  generate
    for (l = 0; l < LINK_SLOTS; l = l + 1) begin : g_slot
      if (l < SMP_NL) begin : g_link
        wire [STATUS_W-1:0] status = lnk_status[STATUS_W*l+:STATUS_W];
        wire unused_admitted = status[SMP_LNK_ST_ADMITTED];  // replaced by cfg_admit
        assign link_up_all[l] = status[SMP_LNK_ST_UP];
        assign link_flagged_all[l] = |lnk_sticky[SMP_LNK_STK_W*l+:SMP_LNK_STK_W];
        assign cfg_all[CFG_W*l+:CFG_W] = {
          lnk_prbs15_r[l],
          lnk_prbs_r[l],
          lnk_bcid_ofs_r[12*l+:12],
          lnk_rd_offset_r[3*l+:3],
          lnk_wr_delay_r[3*l+:3],
          lnk_auto_r[l],
          lnk_mask_r[l]
        };
        assign status_all[STATUS_W*l+:STATUS_W] = {
          status[STATUS_W-1:SMP_LNK_ST_ADMITTED+1],
          lnk_admit_r[l] & ~cal_active[l],
          status[SMP_LNK_ST_ADMITTED-1:0]
        };
        assign prbs_st_all[PRBS_ST_W*l+:PRBS_ST_W] = lnk_prbs_status[PRBS_ST_W*l+:PRBS_ST_W];
        assign sticky_all[SMP_LNK_STK_W*l+:SMP_LNK_STK_W] = lnk_sticky[SMP_LNK_STK_W*l+:SMP_LNK_STK_W];
        assign count_all[COUNT_W*l+:COUNT_W] = lnk_count[COUNT_W*l+:COUNT_W];
        assign bcid_all[BCID_W*l+:BCID_W] = lnk_bcid[BCID_W*l+:BCID_W];
      end else begin : g_empty
        assign link_up_all[l] = 1'b0;
        assign link_flagged_all[l] = 1'b0;
        assign cfg_all[CFG_W*l+:CFG_W] = {CFG_W{1'b0}};
        assign status_all[STATUS_W*l+:STATUS_W] = {STATUS_W{1'b0}};
        assign prbs_st_all[PRBS_ST_W*l+:PRBS_ST_W] = {PRBS_ST_W{1'b0}};
        assign sticky_all[SMP_LNK_STK_W*l+:SMP_LNK_STK_W] = {SMP_LNK_STK_W{1'b0}};
        assign count_all[COUNT_W*l+:COUNT_W] = {COUNT_W{1'b0}};
        assign bcid_all[BCID_W*l+:BCID_W] = {BCID_W{1'b0}};
      end
    end
  endgenerate

  integer k;
  always @(*) begin
    sticky_any = {SMP_LNK_STK_W{1'b0}};
    for (k = 0; k < SMP_NL; k = k + 1) begin
      sticky_any = sticky_any | lnk_sticky[SMP_LNK_STK_W*k+:SMP_LNK_STK_W];
    end
  end

  wire [SMP_IRQ_W-1:0] irq_status = {
    spy_irq,
    rate_irq,
    sticky_r[SMP_STICKY_XU_ERR],
    sticky_r[SMP_STICKY_XL_ERR],
    l1_irq,
    cal_irq,
    sticky_any[SMP_LNK_STK_DOWN],
    sticky_any[SMP_LNK_STK_RX],
    sticky_any[SMP_LNK_STK_BCID],
    sticky_any[SMP_LNK_STK_CRC],
    sticky_r[1:0]
  };

  // GLOBAL READ WORD
  // This is also the old value of a global register under write.
  reg [31:0] glb_word;
  always @(*) begin
    glb_word = 32'd0;
    case (glb_addr)
      A_ID: glb_word = SMP_ID_VALUE;
      A_BUILD: begin
        glb_word[BUILD_NB_LSB+:8] = NUM_BARREL[7:0];
        glb_word[BUILD_NE_LSB+:8] = NUM_ENDCAP[7:0];
        glb_word[BUILD_PAIRS_LSB+:8] = OVL_PAIRS[7:0];
        glb_word[BUILD_ISO_PAIRS_LSB+:4] = ISO_PAIRS[3:0];
        glb_word[BUILD_ISO_SELF_LSB+:4] = ISO_SELF[3:0];
      end
      A_BUILD2: begin
        glb_word[BUILD2_NBOUND_LSB+:10]  = NBOUND[9:0];
        glb_word[BUILD2_TX_START_LSB+:5] = SMP_TX_START[4:0];
      end
      A_TIM_CFG: glb_word[SMP_TIM_CFG_PHASE_LSB+:4] = phase_adj_r;
      A_ORBIT_LEN: glb_word[11:0] = orbit_len_r;
      A_BC_LOAD: glb_word[11:0] = bc_load_r;
      A_TRIG_AGE: glb_word[11:0] = trig_age_r;
      A_LINK_CFG: glb_word[SMP_LINK_CFG_LOCK_LOSS_LSB+:4] = lock_loss_r;
      A_TIM_STATUS: begin
        glb_word[SMP_TIM_STATUS_RUN] = tim_run;
        glb_word[SMP_TIM_STATUS_BC_LSB+:12] = tim_bc;
      end
      A_STICKY: glb_word[3:0] = sticky_r;
      A_IRQ_MASK: glb_word[SMP_IRQ_W-1:0] = irq_mask_r;
      A_IRQ_STATUS: glb_word[SMP_IRQ_W-1:0] = irq_status;
      A_PRBS_TIME_LO: glb_word = prbs_time_snap_r[31:0];
      A_PRBS_TIME_HI: glb_word[15:0] = prbs_time_snap_r[47:32];
      A_ISO_PT_MIN: glb_word[SMP_ISO_PT_MIN_LSB+:4] = iso_pt_min_r;
      A_XCH_CFG: begin
        glb_word[SMP_XCH_CFG_XL_EN] = xch_en_r[0];
        glb_word[SMP_XCH_CFG_XU_EN] = xch_en_r[1];
      end
      A_XCH_CNT: begin
        glb_word[SMP_XCH_CNT_XL_LSB+:16] = xch_cnt_r[15:0];
        glb_word[SMP_XCH_CNT_XU_LSB+:16] = xch_cnt_r[31:16];
      end
      default: begin
        if (glb_addr[4:2] == A_LINK_UP) glb_word = link_up_all[32*glb_addr[1:0]+:32];
        if (glb_addr[4:2] == A_LINK_FLAGGED) glb_word = link_flagged_all[32*glb_addr[1:0]+:32];
      end
    endcase
  end

  // PER-LINK READ WORD
  wire [CFG_W-1:0] cfg_sel = cfg_all[CFG_W*lnk_idx+:CFG_W];
  wire [STATUS_W-1:0] status_sel = status_all[STATUS_W*lnk_idx+:STATUS_W];
  wire [PRBS_ST_W-1:0] prbs_st_sel = prbs_st_all[PRBS_ST_W*lnk_idx+:PRBS_ST_W];
  wire [SMP_LNK_STK_W-1:0] sticky_sel = sticky_all[SMP_LNK_STK_W*lnk_idx+:SMP_LNK_STK_W];
  wire [COUNT_W-1:0] count_sel = count_all[COUNT_W*lnk_idx+:COUNT_W];
  wire [BCID_W-1:0] bcid_sel = bcid_all[BCID_W*lnk_idx+:BCID_W];

  wire [2:0] wr_delay_sel = cfg_sel[4:2];
  wire align_busy_sel = status_sel[SMP_LNK_ST_ALIGN_BUSY];

  reg [31:0] lnk_word;
  always @(*) begin
    lnk_word = 32'd0;
    case (lnk_reg)
      A_LNK_CFG: begin
        lnk_word[SMP_LNK_CFG_MASK] = cfg_sel[0];
        lnk_word[SMP_LNK_CFG_AUTO] = cfg_sel[1];
        lnk_word[SMP_LNK_CFG_PRBS] = cfg_sel[20];
        lnk_word[SMP_LNK_CFG_PRBS15] = cfg_sel[21];
        lnk_word[SMP_LNK_CFG_DELAY_LSB+:3] = cfg_sel[4:2];
        lnk_word[SMP_LNK_CFG_OFFSET_LSB+:3] = cfg_sel[7:5];
        lnk_word[SMP_LNK_CFG_BCID_OFS_LSB+:12] = cfg_sel[19:8];
      end
      A_LNK_STATUS: begin
        lnk_word[STATUS_W-1:0] = status_sel;
        lnk_word[SMP_LNK_ST_PRBS_LOCK] = prbs_st_sel[0];
        lnk_word[SMP_LNK_ST_PRBS_UNLOCKED] = prbs_st_sel[1];
      end
      A_LNK_STICKY: lnk_word[SMP_LNK_STK_W-1:0] = sticky_sel;
      A_LNK_COUNT: lnk_word[COUNT_W-1:0] = count_sel;
      A_LNK_BCID: begin
        lnk_word[11:0] = bcid_sel[11:0];
        lnk_word[SMP_LNK_BCID_OK] = bcid_sel[12];
        lnk_word[SMP_LNK_BCID_VALID] = bcid_sel[13];
      end
      default: lnk_word = 32'd0;
    endcase
  end

  // READ DATA
  // The region-pair and cross-chip tables share one input of the read
  // multiplexer, so the link and global words still pass the same number of
  // inputs.
  wire [SMP_OVL_ENTRY_W-1:0] table_rdata = sel_iso_r ? rbus_iso_rdata : rbus_ovl_rdata;
  wire [31:0] table_word = sel_xch_r ? rbus_xch_rdata :
      {{(32 - SMP_OVL_ENTRY_W) {1'b0}}, table_rdata};
  reg [31:0] rdata;
  always @(*) begin
    case (1'b1)
      sel_glb_r: rdata = glb_word;
      sel_lnk_r: rdata = lnk_word;
      sel_ovl_r, sel_iso_r, sel_xch_r: rdata = table_word;
      sel_cal_r: rdata = rbus_cal_rdata;
      sel_l1_r: rdata = rbus_l1_rdata;
      sel_rate_r: rdata = rbus_rate_rdata;
      sel_spy_r: rdata = rbus_spy_rdata;
      default: rdata = 32'd0;
    endcase
  end

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) apb_prdata_r <= 32'd0;
    else if (apb_rd_act) apb_prdata_r <= rdata;
  end

  // WRITE DECODE
  // Bytes with their strobe low keep the old value, and the refusal rules
  // look at the merged value. The region-pair tables merge their entries
  // themselves.
  wire [31:0] glb_merged = (glb_word & ~strb_mask) | (apb_wdata_r & strb_mask);
  wire [31:0] lnk_merged = (lnk_word & ~strb_mask) | (apb_wdata_r & strb_mask);

  wire glb_wr = apb_wr & sel_glb_r;
  wire lnk_wr = apb_wr & sel_lnk_r;
  wire wr_tim_cfg = glb_wr && glb_addr == A_TIM_CFG;
  wire wr_orbit_len = glb_wr && glb_addr == A_ORBIT_LEN;
  wire wr_bc_load = glb_wr && glb_addr == A_BC_LOAD;
  wire wr_trig_age = glb_wr && glb_addr == A_TRIG_AGE;
  wire wr_link_cfg = glb_wr && glb_addr == A_LINK_CFG;
  wire wr_cmd = glb_wr && glb_addr == A_CMD && apb_strb_r[0];
  wire wr_sticky = glb_wr && glb_addr == A_STICKY && apb_strb_r[0];
  wire wr_irq_mask = glb_wr && glb_addr == A_IRQ_MASK;
  wire wr_iso_pt_min = glb_wr && glb_addr == A_ISO_PT_MIN;
  wire wr_xch_cfg = glb_wr && glb_addr == A_XCH_CFG;
  wire wr_xch_cnt = glb_wr && glb_addr == A_XCH_CNT && apb_strb_r != 4'd0;
  wire wr_lnk_cfg = lnk_wr && lnk_reg == A_LNK_CFG;
  wire wr_lnk_cmd = lnk_wr && lnk_reg == A_LNK_CMD && apb_strb_r[0];
  wire wr_lnk_sticky = lnk_wr && lnk_reg == A_LNK_STICKY && apb_strb_r[0];
  wire wr_lnk_count = lnk_wr && lnk_reg == A_LNK_COUNT && apb_strb_r != 4'd0;

  wire [3:0] new_phase_adj = glb_merged[SMP_TIM_CFG_PHASE_LSB+:4];
  wire [11:0] new_glb12 = glb_merged[11:0];
  wire [3:0] new_lock_loss = glb_merged[SMP_LINK_CFG_LOCK_LOSS_LSB+:4];
  wire [2:0] new_wr_delay = lnk_merged[SMP_LNK_CFG_DELAY_LSB+:3];
  wire [11:0] new_bcid_ofs = lnk_merged[SMP_LNK_CFG_BCID_OFS_LSB+:12];
  wire [CFG_W-1:0] new_cfg = {
    lnk_merged[SMP_LNK_CFG_PRBS15],
    lnk_merged[SMP_LNK_CFG_PRBS],
    new_bcid_ofs,
    lnk_merged[SMP_LNK_CFG_OFFSET_LSB+:3],
    new_wr_delay,
    lnk_merged[SMP_LNK_CFG_AUTO],
    lnk_merged[SMP_LNK_CFG_MASK]
  };

  // REFUSAL RULES
  wire refuse_tim_cfg = new_phase_adj > MAX_PHASE_ADJ;
  wire refuse_orbit_len = new_glb12 < SMP_ORBIT_MIN || new_glb12 <= bc_load_r ||
      new_glb12 <= trig_age_r;
  wire refuse_below_orbit = new_glb12 >= orbit_len_r;
  wire refuse_link_cfg = new_lock_loss == 4'd0;
  wire refuse_lnk_cfg = (new_wr_delay != wr_delay_sel && align_busy_sel) ||
      new_bcid_ofs >= orbit_len_r;

  wire refuse = (wr_tim_cfg && refuse_tim_cfg) || (wr_orbit_len && refuse_orbit_len) ||
      ((wr_bc_load || wr_trig_age) && refuse_below_orbit) || (wr_link_cfg && refuse_link_cfg) ||
      (wr_lnk_cfg && refuse_lnk_cfg) || (sel_cal_r && rbus_cal_refuse) ||
      (sel_l1_r && rbus_l1_refuse) || (sel_rate_r && rbus_rate_refuse) ||
      (sel_spy_r && rbus_spy_refuse);

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) apb_slverr_r <= 1'b0;
    else apb_slverr_r <= (apb_wr_act & refuse) | (apb_rd_act & sel_spy_r & rbus_spy_refuse);
  end

  // GLOBAL REGISTER UPDATE
  wire [3:0] sticky_set = {xch_bad, tim_bcr_orbit_err, tim_bcr_phase_err};
  wire [3:0] sticky_clr = wr_sticky ? apb_wdata_r[3:0] : 4'd0;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      phase_adj_r <= 4'd0;
      orbit_len_r <= SMP_ORBIT_DEFAULT;
      bc_load_r <= 12'd0;
      trig_age_r <= 12'd0;
      lock_loss_r <= SMP_LOCK_LOSS_DEFAULT;
      iso_pt_min_r <= 4'd0;
      irq_mask_r <= {SMP_IRQ_W{1'b0}};
      sticky_r <= 4'd0;
      irq_r <= 1'b0;
      xch_en_r <= 2'd0;
    end else begin
      if (wr_tim_cfg && !refuse_tim_cfg) phase_adj_r <= new_phase_adj;
      if (wr_orbit_len && !refuse_orbit_len) orbit_len_r <= new_glb12;
      if (wr_bc_load && !refuse_below_orbit) bc_load_r <= new_glb12;
      if (wr_trig_age && !refuse_below_orbit) trig_age_r <= new_glb12;
      if (wr_link_cfg && !refuse_link_cfg) lock_loss_r <= new_lock_loss;
      if (wr_irq_mask) irq_mask_r <= glb_merged[SMP_IRQ_W-1:0];
      if (wr_iso_pt_min) iso_pt_min_r <= glb_merged[SMP_ISO_PT_MIN_LSB+:4];
      if (wr_xch_cfg) xch_en_r <= {glb_merged[SMP_XCH_CFG_XU_EN], glb_merged[SMP_XCH_CFG_XL_EN]};
      sticky_r <= (sticky_r & ~sticky_clr) | sticky_set;
      irq_r <= |(irq_status & irq_mask_r);
    end
  end

  // EXCHANGE ERROR COUNTS
  // A write clears both counts at the edge that ends its first access cycle,
  // and a bad crossing counted at that edge is the first count after it.
  genvar x;
  generate
    for (x = 0; x < 2; x = x + 1) begin : g_xch_cnt
      wire [15:0] count = xch_cnt_r[16*x+:16];
      always @(posedge clk_sys or negedge rst_sys_n) begin
        if (!rst_sys_n) begin
          xch_cnt_r[16*x+:16] <= 16'd0;
        end else if (wr_xch_cnt) begin
          xch_cnt_r[16*x+:16] <= {15'd0, xch_bad[x]};
        end else if (xch_bad[x] && count != 16'hFFFF) begin
          xch_cnt_r[16*x+:16] <= count + 16'd1;
        end
      end
    end
  endgenerate

  // CROSSING COPIES
  // The trigger path labels a crossing with the TRIG_AGE that its admission
  // was taken against, which is the value held in cycle 9 of the crossing
  // before, and checks and labels it with one ORBIT_LEN. Writes in between
  // would otherwise give a frame another crossing's BCID.
  localparam [3:0] ADMIT_PHASE = SMP_PHASE_LAST[3:0] - 4'd1;
  reg [11:0] trig_age_admit_r;
  reg [11:0] xing_trig_age_r;
  reg [11:0] xing_orbit_len_r;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      trig_age_admit_r <= 12'd0;
      xing_trig_age_r  <= 12'd0;
      xing_orbit_len_r <= SMP_ORBIT_DEFAULT;
    end else if (!tim_run) begin
      trig_age_admit_r <= trig_age_r;
      xing_trig_age_r  <= trig_age_r;
      xing_orbit_len_r <= orbit_len_r;
    end else begin
      if (tim_phase == ADMIT_PHASE) trig_age_admit_r <= trig_age_r;
      if (tim_phase == SMP_PHASE_LAST[3:0]) begin
        xing_trig_age_r  <= trig_age_admit_r;
        xing_orbit_len_r <= orbit_len_r;
      end
    end
  end

  // PER-LINK UPDATE AND COMMANDS
  // An accepted LNK_CFG write is stored one cycle after its first access
  // cycle, so that the refusal check through the link multiplexer does not
  // also drive the enables of every link. Address, data and the old value are
  // unchanged in that cycle, which is the completing access cycle.
  reg cfg_write_r;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) cfg_write_r <= 1'b0;
    else cfg_write_r <= wr_lnk_cfg && !refuse_lnk_cfg;
  end

  wire align_all = wr_cmd && apb_wdata_r[SMP_CMD_ALIGN_ALL];
  wire snap_all = wr_cmd && apb_wdata_r[SMP_CMD_SNAP_ALL];
  wire align_one = wr_lnk_cmd && apb_wdata_r[SMP_LNK_CMD_ALIGN];
  wire snap_one = wr_lnk_cmd && apb_wdata_r[SMP_LNK_CMD_SNAP];
  wire prbs_clear = wr_cmd && apb_wdata_r[SMP_CMD_PRBS_CLEAR];
  wire prbs_snap = wr_cmd && apb_wdata_r[SMP_CMD_PRBS_SNAP];

  generate
    for (l = 0; l < SMP_NL; l = l + 1) begin : g_cfg
      wire hit = lnk_idx == l;
      wire apb_cfg = cfg_write_r && hit;
      // A BCID_OFS stored at the end of cycle 9 or 10 reaches the frame check
      // of the next crossing but not its admission, so the link sits out
      // that crossing.
      // The link and byte lanes of the write are decoded into a register in
      // the first access cycle, so that cfg_admit leaves this unit two gates
      // after a register. They are unchanged in the completing cycle.
      reg  ofs_sel_r;
      always @(posedge clk_sys or negedge rst_sys_n) begin
        if (!rst_sys_n) ofs_sel_r <= 1'b0;
        else ofs_sel_r <= hit && (apb_strb_r[2] || apb_strb_r[3]);  // BCID_OFS is 27:16
      end
      wire ofs_write = cfg_write_r && ofs_sel_r;
      // An APB write of the same link in the same cycle wins over the engine.
      wire cal_hit = cal_cfg_wr && (cal_cfg_link == l) && !apb_cfg;

      always @(posedge clk_sys or negedge rst_sys_n) begin
        if (!rst_sys_n) begin
          lnk_mask_r[l] <= SMP_LNK_CFG_RESET[SMP_LNK_CFG_MASK];
          lnk_auto_r[l] <= SMP_LNK_CFG_RESET[SMP_LNK_CFG_AUTO];
          lnk_prbs_r[l] <= SMP_LNK_CFG_RESET[SMP_LNK_CFG_PRBS];
          lnk_prbs15_r[l] <= SMP_LNK_CFG_RESET[SMP_LNK_CFG_PRBS15];
          lnk_wr_delay_r[3*l+:3] <= SMP_LNK_CFG_RESET[SMP_LNK_CFG_DELAY_LSB+:3];
          lnk_rd_offset_r[3*l+:3] <= SMP_LNK_CFG_RESET[SMP_LNK_CFG_OFFSET_LSB+:3];
          lnk_bcid_ofs_r[12*l+:12] <= SMP_LNK_CFG_RESET[SMP_LNK_CFG_BCID_OFS_LSB+:12];
          lnk_admit_r[l] <= 1'b1;
        end else begin
          if (apb_cfg) begin
            lnk_mask_r[l] <= new_cfg[0];
            lnk_auto_r[l] <= new_cfg[1];
            lnk_wr_delay_r[3*l+:3] <= new_cfg[4:2];
            lnk_rd_offset_r[3*l+:3] <= new_cfg[7:5];
            lnk_bcid_ofs_r[12*l+:12] <= new_cfg[19:8];
            lnk_prbs_r[l] <= new_cfg[20];
            lnk_prbs15_r[l] <= new_cfg[21];
          end else if (cal_hit) begin
            if (cal_cfg_en[CAL_EN_MASK]) lnk_mask_r[l] <= cal_cfg_mask;
            if (cal_cfg_en[CAL_EN_DELAY]) lnk_wr_delay_r[3*l+:3] <= cal_cfg_wr_delay;
            if (cal_cfg_en[CAL_EN_OFFSET]) lnk_rd_offset_r[3*l+:3] <= cal_cfg_rd_offset;
            if (cal_cfg_en[CAL_EN_BCID_OFS]) lnk_bcid_ofs_r[12*l+:12] <= cal_cfg_bcid_ofs;
          end
          // Held low while the engine holds the link, because a MASK that
          // the engine writes as it lets go would otherwise reach this
          // register one cycle after the link is released.
          lnk_admit_r[l] <= !lnk_mask_r[l] && lnk_bcid_ofs_r[12*l+:12] == trig_age_r && !cal_active[l] &&
              !ofs_write;
        end
      end

      assign cfg_admit[l] = lnk_admit_r[l] && !ofs_write;

      assign reg_align_req[l] = align_all || (align_one && hit);
      assign reg_snap_req[l] = snap_all || (snap_one && hit) || (prbs_snap && lnk_prbs_r[l]);
      assign reg_cnt_clr[l] = (wr_lnk_count && hit) || (prbs_clear && lnk_prbs_r[l]);
      assign reg_prbs_clr[l] = prbs_clear && lnk_prbs_r[l];
      assign reg_sticky_clr[SMP_LNK_STK_W*l+:SMP_LNK_STK_W] =
          (wr_lnk_sticky && hit) ? apb_wdata_r[SMP_LNK_STK_W-1:0] : {SMP_LNK_STK_W{1'b0}};
    end
  endgenerate

  // PRBS TIME BASE
  // Counts the words of one link, eight per crossing, while any link is in
  // PRBS mode. The three low bits stay zero.
  localparam [44:0] PRBS_XING_MAX = {45{1'b1}};
  reg [44:0] prbs_xing_r;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      prbs_xing_r <= 45'd0;
      prbs_time_snap_r <= 48'd0;
    end else begin
      if (prbs_clear) begin
        prbs_xing_r <= 45'd0;
      end else if (tim_strobe && |lnk_prbs_r && prbs_xing_r != PRBS_XING_MAX) begin
        prbs_xing_r <= prbs_xing_r + 45'd1;
      end
      if (prbs_snap) begin
        prbs_time_snap_r <= {prbs_xing_r, 3'b000};
      end
    end
  end

  // REGION-PAIR AND CROSS-CHIP TABLE BUS
  // Data and byte strobes come straight from the access registers, so the
  // table write path does not pass through the read-back of the entry.
  assign rbus_ovl_wr = apb_wr & sel_ovl_r;
  assign rbus_iso_wr = apb_wr & sel_iso_r;
  assign rbus_xch_wr = apb_wr & sel_xch_r;
  assign rbus_ovl_addr = apb_addr_r;
  assign rbus_ovl_wdata = apb_wdata_r[SMP_OVL_ENTRY_W-1:0];
  assign rbus_ovl_wstrb = apb_strb_r[2:0];

  // UNIT REGISTER BUS
  // Units merge the byte mask with their own old values and refuse in the
  // access cycle. A refused write is not applied by the unit.
  assign rbus_addr = apb_addr_r;
  assign rbus_wdata = apb_wdata_r;
  assign rbus_wmask = strb_mask;
  assign rbus_cal_wr = apb_wr & sel_cal_r;
  assign rbus_l1_wr = apb_wr & sel_l1_r;
  assign rbus_write = apb_write_r;
  assign rbus_rate_req = apb_wait & sel_rate_r;
  assign rbus_spy_req = apb_wait & sel_spy_r;
  assign rbus_spy_win = sel_spy_win_r;

  // OUTPUTS
  assign apb_prdata = apb_prdata_r;
  assign apb_pready = apb_ready_r;
  assign apb_pslverr = apb_slverr_r;
  assign irq = irq_r;

  assign cfg_phase_adj = phase_adj_r;
  assign cfg_orbit_len = orbit_len_r;
  assign cfg_bc_load = bc_load_r;
  assign cfg_trig_age = trig_age_r;
  assign cfg_xing_trig_age = xing_trig_age_r;
  assign cfg_xing_orbit_len = xing_orbit_len_r;
  assign cfg_lock_loss = lock_loss_r;
  assign cfg_iso_pt_min = iso_pt_min_r;
  assign cfg_xch_en = xch_en_r;
  assign cfg_mask = lnk_mask_r;
  assign cfg_auto = lnk_auto_r;
  assign cfg_prbs = lnk_prbs_r;
  assign cfg_prbs15 = lnk_prbs15_r;
  assign cfg_wr_delay = lnk_wr_delay_r;
  assign cfg_rd_offset = lnk_rd_offset_r;
  assign cfg_bcid_ofs = lnk_bcid_ofs_r;

  // UNUSED INPUTS
  wire unused_inputs = ^{apb_pprot, apb_paddr[1:0], glb_merged[31:12]};

endmodule
