// Unit testbench of smp_regs: APB driver, bus monitor and a register model written from the map.
`timescale 1ps / 1fs
module tb_smp_regs #(
    parameter int NUM_BARREL = 8,
    parameter int NUM_ENDCAP = 16
);

  localparam int NL = NUM_BARREL + NUM_ENDCAP;
  localparam int OVL_PAIRS = 2;
  localparam int NBOUND = NUM_BARREL + 2 * NUM_ENDCAP;
  localparam int OVL_ENTRIES = NBOUND * OVL_PAIRS;
  localparam int ISO_PAIRS = 2;
  localparam int ISO_SELF = 2;
  localparam int ISO_ENTRIES = NBOUND * ISO_PAIRS;
  localparam int SELF_ENTRIES = 2 * ISO_SELF;
  localparam int TX_START = (NUM_BARREL == 32) ? 22 : 18;
  localparam int XCH_OVL_ENTRIES = 8 * OVL_PAIRS;  // four edge boundaries at each end
  localparam int XCH_ISO_ENTRIES = 8 * ISO_PAIRS;
  localparam realtime HALF_PERIOD = 1136.5;  // 440 MHz
  localparam realtime RELEASE_AT = 50;
  localparam realtime DRIVE_AT = 300;
  localparam realtime CHECK_AT = 2000;
  localparam longint MAX_CYCLES = 2000000;

  // MAP, as listed in the register tables
  localparam logic [31:0] ID_VALUE = 32'h534D_0102;  // release 1.2: "SM", major 1, minor 2
  localparam logic [15:0] R_ID = 16'h0000;
  localparam logic [15:0] R_BUILD = 16'h0004;
  localparam logic [15:0] R_BUILD2 = 16'h0008;
  localparam logic [15:0] R_TIM_CFG = 16'h0010;
  localparam logic [15:0] R_ORBIT_LEN = 16'h0014;
  localparam logic [15:0] R_BC_LOAD = 16'h0018;
  localparam logic [15:0] R_TRIG_AGE = 16'h001C;
  localparam logic [15:0] R_LINK_CFG = 16'h0020;
  localparam logic [15:0] R_TIM_STATUS = 16'h0024;
  localparam logic [15:0] R_CMD = 16'h0028;
  localparam logic [15:0] R_STICKY = 16'h0030;
  localparam logic [15:0] R_IRQ_MASK = 16'h0034;
  localparam logic [15:0] R_IRQ_STATUS = 16'h0038;
  localparam logic [15:0] R_LINK_UP = 16'h0040;
  localparam logic [15:0] R_LINK_FLAGGED = 16'h0050;
  localparam logic [15:0] R_PRBS_TIME_LO = 16'h0060;
  localparam logic [15:0] R_PRBS_TIME_HI = 16'h0064;
  localparam logic [15:0] R_ISO_PT_MIN = 16'h0068;
  localparam logic [15:0] R_XCH_CFG = 16'h006C;
  localparam logic [15:0] R_XCH_CNT = 16'h0070;
  localparam logic [15:0] LINK_BASE = 16'h1000;
  localparam logic [15:0] O_CFG = 16'h00;
  localparam logic [15:0] O_CMD = 16'h04;
  localparam logic [15:0] O_STATUS = 16'h08;
  localparam logic [15:0] O_STICKY = 16'h0C;
  localparam logic [15:0] O_COUNT = 16'h10;
  localparam logic [15:0] O_BCID = 16'h14;
  localparam logic [15:0] OVL_BASE = 16'h4000;
  localparam logic [15:0] ISO_BASE = 16'h5000;
  localparam logic [15:0] ISO_SELF_BASE = 16'h5800;
  localparam logic [15:0] XCH_OVL_BASE = 16'h5C00;
  localparam logic [15:0] XCH_ISO_BASE = 16'h5C80;
  localparam logic [31:0] XCH_ENTRY_FIELDS = 32'h0001_00FF;  // ROI_LOCAL, EN
  localparam logic [31:0] BUILD_VALUE = {
    4'(ISO_SELF), 4'(ISO_PAIRS), 8'(OVL_PAIRS), 8'(NUM_ENDCAP), 8'(NUM_BARREL)
  };
  localparam logic [31:0] LNK_CFG_RESET = 32'h0000_0542;
  localparam logic [31:0] LNK_CFG_FIELDS = 32'h0FFF_077F;

  function automatic logic [15:0] link_addr(int link, logic [15:0] offset);
    return LINK_BASE + 16'(32 * link) + offset;
  endfunction

  function automatic logic [15:0] ovl_addr(int entry);
    return OVL_BASE + 16'(4 * entry);
  endfunction

  // Boundary entry b * ISO_PAIRS + e, and same-link entry t * ISO_SELF + e
  function automatic logic [15:0] iso_addr(int entry);
    return ISO_BASE + 16'(4 * entry);
  endfunction

  function automatic logic [15:0] self_addr(int entry);
    return ISO_SELF_BASE + 16'(4 * entry);
  endfunction

  // Cross-chip entries, index (4 * end + boundary) * pairs + entry
  function automatic logic [15:0] xov_addr(int entry);
    return XCH_OVL_BASE + 16'(4 * entry);
  endfunction

  function automatic logic [15:0] xiso_addr(int entry);
    return XCH_ISO_BASE + 16'(4 * entry);
  endfunction

  // DUT
  logic clk_sys;
  logic rst_sys_n = 1'b1;
  logic [15:0] apb_paddr = '0;
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [31:0] apb_pwdata = '0;
  logic [3:0] apb_pstrb = '0;
  logic [2:0] apb_pprot = '0;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;
  logic [3:0] cfg_phase_adj;
  logic [11:0] cfg_orbit_len;
  logic [11:0] cfg_bc_load;
  logic [11:0] cfg_trig_age;
  logic [11:0] cfg_xing_trig_age;
  logic [11:0] cfg_xing_orbit_len;
  logic [3:0] cfg_lock_loss;
  logic [NL-1:0] cfg_mask;
  logic [NL-1:0] cfg_auto;
  logic [NL-1:0] cfg_prbs;
  logic [NL-1:0] cfg_prbs15;
  logic [NL-1:0] reg_prbs_clr;
  logic [2*NL-1:0] lnk_prbs_status = '0;
  logic [NL-1:0] cfg_admit;
  logic [3*NL-1:0] cfg_wr_delay;
  logic [3*NL-1:0] cfg_rd_offset;
  logic [12*NL-1:0] cfg_bcid_ofs;
  logic [3:0] cfg_iso_pt_min;
  logic [1:0] cfg_xch_en;
  logic [NL-1:0] reg_align_req;
  logic [NL-1:0] reg_snap_req;
  logic [NL-1:0] reg_cnt_clr;
  logic [4*NL-1:0] reg_sticky_clr;
  logic tim_run = 1'b0;
  logic [3:0] tim_phase;
  wire tim_strobe = tim_run && tim_phase == 4'd0;
  logic [11:0] tim_bc = '0;
  logic tim_bcr_phase_err = 1'b0;
  logic tim_bcr_orbit_err = 1'b0;
  logic [9*NL-1:0] lnk_status = '0;
  logic [4*NL-1:0] lnk_sticky = '0;
  logic [16*NL-1:0] lnk_count = '0;
  logic [14*NL-1:0] lnk_bcid = '0;
  logic [1:0] xch_pulse = '0;  // directed bad crossings, in cycle 4
  logic [1:0] xch_random_pulse = '0;
  logic [1:0] xch_xfer = '0;  // bad crossings placed in an access cycle
  wire [1:0] xch_bad = xch_pulse | xch_random_pulse | xch_xfer;
  logic rbus_ovl_wr;
  logic rbus_iso_wr;
  logic [9:0] rbus_ovl_addr;
  logic [16:0] rbus_ovl_wdata;
  logic [2:0] rbus_ovl_wstrb;
  wire [16:0] rbus_ovl_wmask = {rbus_ovl_wstrb[2], {8{rbus_ovl_wstrb[1]}}, {8{rbus_ovl_wstrb[0]}}};
  logic [16:0] rbus_ovl_rdata;
  logic [16:0] rbus_iso_rdata;
  logic rbus_xch_wr;
  logic [31:0] rbus_xch_rdata;
  logic [9:0] rbus_addr;
  logic [31:0] rbus_wdata;
  logic [31:0] rbus_wmask;
  logic rbus_cal_wr;
  logic rbus_l1_wr;
  logic rbus_write;
  logic rbus_rate_req;
  logic rate_ack;
  logic rate_read_issued_q;
  logic rbus_spy_req;
  logic rbus_spy_win;
  logic spy_ack;
  logic spy_read_issued_q;
  wire unused_rbus = ^{rbus_addr, rbus_wdata, rbus_wmask, rbus_cal_wr, rbus_l1_wr};

  // RATE UNIT STAND-IN
  // Acknowledges registers at once and counter reads one cycle later, as the
  // rate unit does, and reads zero.
  always_ff @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) rate_read_issued_q <= 1'b0;
    else rate_read_issued_q <= rbus_rate_req & ~rate_ack;
  end

  assign rate_ack = rbus_rate_req & (rbus_write | rbus_addr[9:8] == 2'd0 | rate_read_issued_q);

  // SPY UNIT STAND-IN
  // Acknowledges registers and writes at once and window reads one cycle
  // later, as the spy unit does with no mode running, and reads zero.
  always_ff @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) spy_read_issued_q <= 1'b0;
    else spy_read_issued_q <= rbus_spy_req & ~spy_ack;
  end

  assign spy_ack = rbus_spy_req & (rbus_write | ~rbus_spy_win | spy_read_issued_q);

  initial begin
    clk_sys = 1'b0;
    forever #(HALF_PERIOD) clk_sys = ~clk_sys;
  end

  smp_regs #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP),
      .OVL_PAIRS (OVL_PAIRS),
      .ISO_PAIRS (ISO_PAIRS),
      .ISO_SELF  (ISO_SELF),
      .NBOUND    (NBOUND)
  ) u_dut (
      .clk_sys          (clk_sys),
      .rst_sys_n        (rst_sys_n),
      .apb_paddr        (apb_paddr),
      .apb_psel         (apb_psel),
      .apb_penable      (apb_penable),
      .apb_pwrite       (apb_pwrite),
      .apb_pwdata       (apb_pwdata),
      .apb_pstrb        (apb_pstrb),
      .apb_pprot        (apb_pprot),
      .apb_prdata       (apb_prdata),
      .apb_pready       (apb_pready),
      .apb_pslverr      (apb_pslverr),
      .irq              (irq),
      .cfg_phase_adj    (cfg_phase_adj),
      .cfg_orbit_len    (cfg_orbit_len),
      .cfg_bc_load      (cfg_bc_load),
      .cfg_trig_age     (cfg_trig_age),
      .cfg_xing_trig_age (cfg_xing_trig_age),
      .cfg_xing_orbit_len(cfg_xing_orbit_len),
      .cfg_lock_loss    (cfg_lock_loss),
      .cfg_mask         (cfg_mask),
      .cfg_auto         (cfg_auto),
      .cfg_prbs         (cfg_prbs),
      .cfg_prbs15       (cfg_prbs15),
      .cfg_admit        (cfg_admit),
      .cfg_wr_delay     (cfg_wr_delay),
      .cfg_rd_offset    (cfg_rd_offset),
      .cfg_bcid_ofs     (cfg_bcid_ofs),
      .cfg_iso_pt_min   (cfg_iso_pt_min),
      .cfg_xch_en       (cfg_xch_en),
      .reg_align_req    (reg_align_req),
      .reg_snap_req     (reg_snap_req),
      .reg_cnt_clr      (reg_cnt_clr),
      .reg_sticky_clr   (reg_sticky_clr),
      .reg_prbs_clr     (reg_prbs_clr),
      .tim_run          (tim_run),
      .tim_strobe       (tim_strobe),
      .tim_phase        (tim_phase),
      .tim_bc           (tim_bc),
      .tim_bcr_phase_err(tim_bcr_phase_err),
      .tim_bcr_orbit_err(tim_bcr_orbit_err),
      .lnk_status       (lnk_status),
      .lnk_prbs_status  (lnk_prbs_status),
      .lnk_sticky       (lnk_sticky),
      .lnk_count        (lnk_count),
      .lnk_bcid         (lnk_bcid),
      .xch_bad          (xch_bad),
      .rbus_ovl_wr      (rbus_ovl_wr),
      .rbus_iso_wr      (rbus_iso_wr),
      .rbus_xch_wr      (rbus_xch_wr),
      .rbus_ovl_addr    (rbus_ovl_addr),
      .rbus_ovl_wdata   (rbus_ovl_wdata),
      .rbus_ovl_wstrb   (rbus_ovl_wstrb),
      .rbus_ovl_rdata   (rbus_ovl_rdata),
      .rbus_iso_rdata   (rbus_iso_rdata),
      .rbus_xch_rdata   (rbus_xch_rdata),
      .rbus_addr        (rbus_addr),
      .rbus_wdata       (rbus_wdata),
      .rbus_wmask       (rbus_wmask),
      .rbus_cal_wr      (rbus_cal_wr),
      .rbus_cal_rdata   (32'd0),
      .rbus_cal_refuse  (1'b0),
      .cal_irq          (1'b0),
      .rbus_l1_wr       (rbus_l1_wr),
      .rbus_l1_rdata    (32'd0),
      .rbus_l1_refuse   (1'b0),
      .l1_irq           (4'd0),
      .rbus_write       (rbus_write),
      .rbus_rate_req    (rbus_rate_req),
      .rate_ack         (rate_ack),
      .rbus_rate_rdata  (32'd0),
      .rbus_rate_refuse (1'b0),
      .rate_irq         (2'd0),
      .rbus_spy_req     (rbus_spy_req),
      .rbus_spy_win     (rbus_spy_win),
      .spy_ack          (spy_ack),
      .rbus_spy_rdata   (32'd0),
      .rbus_spy_refuse  (1'b0),
      .spy_irq          (1'b0),
      .cal_cfg_wr       (1'b0),
      .cal_cfg_link     (7'd0),
      .cal_cfg_en       (4'd0),
      .cal_cfg_mask     (1'b0),
      .cal_cfg_wr_delay (3'd0),
      .cal_cfg_rd_offset(3'd0),
      .cal_cfg_bcid_ofs (12'd0),
      .cal_active       ('0)
  );

  bind smp_regs smp_apb_chk u_apb_chk (
      .clk_sys    (clk_sys),
      .rst_sys_n  (rst_sys_n),
      .apb_paddr  (apb_paddr),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr)
  );

  // OVERLAP TABLE STAND-IN
  // The read-back selects the entry by the word address of PADDR taken at the
  // last edge, and a write takes the bits under the byte mask at the edge, as
  // the overlap unit behaves.
  logic [16:0] table_mem[OVL_ENTRIES];
  logic [9:0] table_raddr;

  always @(posedge clk_sys) table_raddr <= apb_paddr[11:2];

  assign rbus_ovl_rdata = (int'(table_raddr) < OVL_ENTRIES) ? table_mem[int'(table_raddr)] : 17'h1FFFF;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      for (int e = 0; e < OVL_ENTRIES; e++) table_mem[e] <= '0;
    end else if (rbus_ovl_wr) begin
      if (int'(rbus_ovl_addr) < OVL_ENTRIES) table_mem[int'(rbus_ovl_addr)] <=
            (table_mem[int'(rbus_ovl_addr)] & ~rbus_ovl_wmask) | (rbus_ovl_wdata & rbus_ovl_wmask);
    end
  end

  // ISOLATION TABLE STAND-IN
  // Boundary entries sit at word addresses 0 up and same-link entries at 512
  // up, in the address of the table bus. Words outside both tables read all
  // ones here, so the register file must not select them.
  logic [16:0] iso_mem[ISO_ENTRIES];
  logic [16:0] self_mem[SELF_ENTRIES];
  int n_iso_strobes;  // cycles with rbus_iso_wr high

  function automatic logic [16:0] iso_stand_in(logic [9:0] word);
    if (!word[9] && int'(word) < ISO_ENTRIES) return iso_mem[int'(word)];
    if (word[9] && int'(word[8:0]) < SELF_ENTRIES) return self_mem[int'(word[8:0])];
    return 17'h1FFFF;
  endfunction

  assign rbus_iso_rdata = iso_stand_in(table_raddr);

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      for (int e = 0; e < ISO_ENTRIES; e++) iso_mem[e] <= '0;
      for (int e = 0; e < SELF_ENTRIES; e++) self_mem[e] <= '0;
    end else if (rbus_iso_wr) begin
      n_iso_strobes <= n_iso_strobes + 1;
      if (!rbus_ovl_addr[9] && int'(rbus_ovl_addr) < ISO_ENTRIES)
        iso_mem[int'(rbus_ovl_addr)] <= (iso_mem[int'(rbus_ovl_addr)] & ~rbus_ovl_wmask) |
            (rbus_ovl_wdata & rbus_ovl_wmask);
      if (rbus_ovl_addr[9] && int'(rbus_ovl_addr[8:0]) < SELF_ENTRIES)
        self_mem[int'(rbus_ovl_addr[8:0])] <= (self_mem[int'(rbus_ovl_addr[8:0])] &
            ~rbus_ovl_wmask) | (rbus_ovl_wdata & rbus_ovl_wmask);
    end
  end

  // CROSS-CHIP TABLE STAND-IN
  // Overlap entries sit at word addresses 768 up and isolation entries at 800
  // up, in the address of the table bus, and hold ROI_LOCAL and EN. Every
  // other word reads all ones here, so the register file must not select it.
  // xch_probe is ORed into the read-back of an entry to show that all 32 bits
  // reach PRDATA.
  logic [31:0] xov_mem[XCH_OVL_ENTRIES];
  logic [31:0] xiso_mem[XCH_ISO_ENTRIES];
  logic [31:0] xch_probe = '0;

  function automatic logic [31:0] xch_stand_in(logic [9:0] word);
    if (word >= 10'h300 && int'(word) < 'h300 + XCH_OVL_ENTRIES)
      return xov_mem[int'(word)-'h300] | xch_probe;
    if (word >= 10'h320 && int'(word) < 'h320 + XCH_ISO_ENTRIES)
      return xiso_mem[int'(word)-'h320] | xch_probe;
    return '1;
  endfunction

  assign rbus_xch_rdata = xch_stand_in(table_raddr);

  wire [31:0] rbus_xch_wmask = {15'd0, rbus_ovl_wmask} & XCH_ENTRY_FIELDS;
  int n_xch_strobes;  // cycles with rbus_xch_wr high

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      for (int e = 0; e < XCH_OVL_ENTRIES; e++) xov_mem[e] <= '0;
      for (int e = 0; e < XCH_ISO_ENTRIES; e++) xiso_mem[e] <= '0;
    end else if (rbus_xch_wr) begin
      n_xch_strobes <= n_xch_strobes + 1;
      if (rbus_ovl_addr >= 10'h300 && int'(rbus_ovl_addr) < 'h300 + XCH_OVL_ENTRIES)
        xov_mem[int'(rbus_ovl_addr)-'h300] <= (xov_mem[int'(rbus_ovl_addr)-'h300] & ~rbus_xch_wmask) |
            ({15'd0, rbus_ovl_wdata} & rbus_xch_wmask);
      if (rbus_ovl_addr >= 10'h320 && int'(rbus_ovl_addr) < 'h320 + XCH_ISO_ENTRIES)
        xiso_mem[int'(rbus_ovl_addr)-'h320] <= (xiso_mem[int'(rbus_ovl_addr)-'h320] &
            ~rbus_xch_wmask) | ({15'd0, rbus_ovl_wdata} & rbus_xch_wmask);
    end
  end

  function automatic bit long_read(bit write, logic [15:0] addr);
    return !write && (addr >= 16'h6400 && addr < 16'h7000 || addr >= 16'h8000 && addr < 16'h9000);
  endfunction

  // FAILURE AND WATCHDOG
  longint cyc = 0;
  int errors = 0;

  task automatic fail(input string reason);
    $display("FAIL: smp_regs %s", reason);
    $fatal(1);
  endtask

  task automatic mismatch(input string what, input string got, input string exp);
    errors++;
    if (errors <= 10) $display("cycle %0d: %s is %s, expected %s", cyc, what, got, exp);
    if (errors >= 50) fail("too many mismatches");
  endtask

  `define CHECK(name, got, exp) \
    if ((got) !== (exp)) mismatch(name, $sformatf("0x%0h", got), $sformatf("0x%0h", exp));


  // REGISTER MODEL
  logic [3:0] m_phase_adj;
  logic [11:0] m_orbit_len;
  logic [11:0] m_bc_load;
  logic [11:0] m_trig_age;
  logic [3:0] m_lock_loss;
  logic [3:0] m_iso_pt_min;
  logic [15:0] m_irq_mask;  // IRQ_MASK is SMP_IRQ_W wide
  logic [3:0] m_sticky;  // BCR_PHASE, BCR_ORBIT, XL_ERR, XU_ERR
  logic [1:0] m_xch_en;
  logic [15:0] m_xch_cnt[2];  // lower end, upper end
  bit m_xch_cnt_done;  // XCH_CNT write completes in this cycle
  logic [1:0] last_sticky_clear;  // XL_ERR and XU_ERR cleared at the last edge
  logic [31:0] m_xov[XCH_OVL_ENTRIES];
  logic [31:0] m_xiso[XCH_ISO_ENTRIES];
  logic [31:0] m_lnk_cfg[NL];
  // LNK_CFG as the configuration ports show it, two monitor steps behind the
  // register, because an accepted write is stored one cycle after its access.
  logic [31:0] m_lnk_cfg_port[NL];
  logic [31:0] m_lnk_cfg_next[NL];
  logic [16:0] m_table[OVL_ENTRIES];
  logic [16:0] m_iso[ISO_ENTRIES];
  logic [16:0] m_self[SELF_ENTRIES];
  logic [NL-1:0] m_admit;  // registered admit as the port shows it
  // Accepted LNK_CFG writes with a strobe over BCID_OFS, which the register
  // stores at the end of the cycle after the access
  logic [NL-1:0] m_ofs_now;
  logic [11:0] m_age_admit;  // TRIG_AGE of the last admission sample
  logic [11:0] m_xing_age;
  logic [11:0] m_xing_orbit;
  logic m_irq;

  // PRBS time base in crossings, and its last snapshot in words
  logic [44:0] m_prbs_xing;
  logic [47:0] m_prbs_snap;

  function automatic logic [NL-1:0] prbs_links();
    logic [NL-1:0] links;
    for (int l = 0; l < NL; l++) links[l] = m_lnk_cfg_port[l][2];
    return links;
  endfunction

  task automatic model_reset();
    m_phase_adj = 4'd0;
    m_orbit_len = 12'd3564;
    m_bc_load = 12'd0;
    m_trig_age = 12'd0;
    m_lock_loss = 4'd4;
    m_iso_pt_min = 4'd0;
    m_irq_mask = 16'd0;
    m_sticky = 4'd0;
    m_xch_en = 2'd0;
    m_xch_cnt = '{16'd0, 16'd0};
    m_xch_cnt_done = 1'b0;
    last_sticky_clear = 2'd0;
    for (int e = 0; e < XCH_OVL_ENTRIES; e++) m_xov[e] = '0;
    for (int e = 0; e < XCH_ISO_ENTRIES; e++) m_xiso[e] = '0;
    m_irq = 1'b0;
    for (int l = 0; l < NL; l++) begin
      m_lnk_cfg[l] = LNK_CFG_RESET;
      m_lnk_cfg_port[l] = LNK_CFG_RESET;
      m_lnk_cfg_next[l] = LNK_CFG_RESET;
    end
    for (int e = 0; e < OVL_ENTRIES; e++) m_table[e] = '0;
    for (int e = 0; e < ISO_ENTRIES; e++) m_iso[e] = '0;
    for (int e = 0; e < SELF_ENTRIES; e++) m_self[e] = '0;
    m_ofs_now = '0;
    m_admit = admit_now();
    m_age_admit = 12'd0;
    m_xing_age = 12'd0;
    m_xing_orbit = 12'd3564;
    m_prbs_xing = '0;
    m_prbs_snap = '0;
  endtask

  function automatic logic [NL-1:0] admit_now();
    logic [NL-1:0] admit;
    for (int l = 0; l < NL; l++) begin
      admit[l] = !m_lnk_cfg_port[l][0] && m_lnk_cfg_port[l][27:16] == m_trig_age;
    end
    return admit;
  endfunction

  function automatic logic [8:0] status_of(int link);
    logic [8:0] status = lnk_status[9*link+:9];
    status[6] = m_admit[link];
    return status;
  endfunction

  // the spy and rate bits 15:13 (tied low here), XU_ERR 12, XL_ERR 11, the level-1
  // and calibration bits 10:6 (tied low here), the OR of the link flags 5:2,
  // BCR_ORBIT 1 and BCR_PHASE 0
  function automatic logic [15:0] irq_status();
    logic [3:0] any = '0;
    for (int l = 0; l < NL; l++) any |= lnk_sticky[4*l+:4];
    return {3'b000, m_sticky[3:2], 5'b00000, any, m_sticky[1:0]};
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return (old & ~mask) | (data & mask);
  endfunction

  function automatic logic [31:0] model_read(logic [15:0] addr);
    logic [15:0] word = addr & 16'hFFFC;
    int link;
    int entry;
    if (word < 16'h0080) begin
      case (word)
        R_ID: return ID_VALUE;
        R_BUILD: return BUILD_VALUE;
        R_BUILD2: return {11'd0, 5'(TX_START), 6'd0, 10'(NBOUND)};
        R_TIM_CFG: return {28'd0, m_phase_adj};
        R_ORBIT_LEN: return {20'd0, m_orbit_len};
        R_BC_LOAD: return {20'd0, m_bc_load};
        R_TRIG_AGE: return {20'd0, m_trig_age};
        R_LINK_CFG: return {28'd0, m_lock_loss};
        R_TIM_STATUS: return {4'd0, tim_bc, 15'd0, tim_run};
        R_STICKY: return {28'd0, m_sticky};
        R_IRQ_MASK: return {16'd0, m_irq_mask};
        R_IRQ_STATUS: return {16'd0, irq_status()};
        R_PRBS_TIME_LO: return m_prbs_snap[31:0];
        R_PRBS_TIME_HI: return {16'd0, m_prbs_snap[47:32]};
        R_ISO_PT_MIN: return {28'd0, m_iso_pt_min};
        R_XCH_CFG: return {30'd0, m_xch_en};
        R_XCH_CNT: return {m_xch_cnt[1], m_xch_cnt[0]};
        default: ;
      endcase
      if (word >= R_LINK_UP && word < R_LINK_UP + 16'h10) begin
        logic [31:0] up = '0;
        for (int b = 0; b < 32; b++) begin
          link = 32 * int'(word[3:2]) + b;
          if (link < NL) up[b] = lnk_status[9*link+7];
        end
        return up;
      end
      if (word >= R_LINK_FLAGGED && word < R_LINK_FLAGGED + 16'h10) begin
        logic [31:0] flagged = '0;
        for (int b = 0; b < 32; b++) begin
          link = 32 * int'(word[3:2]) + b;
          if (link < NL) flagged[b] = |lnk_sticky[4*link+:4];
        end
        return flagged;
      end
      return '0;
    end
    if (word >= LINK_BASE && word < 16'h2000) begin
      link = (int'(word) - int'(LINK_BASE)) / 32;
      if (link >= NL) return '0;
      case (word - link_addr(
          link, 16'h0
      ))
        O_CFG: return m_lnk_cfg[link];
        O_STATUS: return {21'd0, lnk_prbs_status[2*link+:2], status_of(link)};
        O_STICKY: return {28'd0, lnk_sticky[4*link+:4]};
        O_COUNT: return {16'd0, lnk_count[16*link+:16]};
        O_BCID: return {15'd0, lnk_bcid[14*link+13], 3'd0, lnk_bcid[14*link+:13]};
        default: return '0;
      endcase
    end
    if (word >= OVL_BASE && word < 16'h5000) begin
      entry = (int'(word) - int'(OVL_BASE)) / 4;
      if (entry < OVL_ENTRIES) return {15'd0, m_table[entry]};
    end
    if (word >= ISO_BASE && word < ISO_SELF_BASE) begin
      entry = (int'(word) - int'(ISO_BASE)) / 4;
      if (entry < ISO_ENTRIES) return {15'd0, m_iso[entry]};
    end
    if (word >= ISO_SELF_BASE && word < XCH_OVL_BASE) begin
      entry = (int'(word) - int'(ISO_SELF_BASE)) / 4;
      if (entry < SELF_ENTRIES) return {15'd0, m_self[entry]};
    end
    if (word >= XCH_OVL_BASE && word < XCH_ISO_BASE) begin
      entry = (int'(word) - int'(XCH_OVL_BASE)) / 4;
      if (entry < XCH_OVL_ENTRIES) return m_xov[entry] | xch_probe;
    end
    if (word >= XCH_ISO_BASE && word < 16'h5D00) begin
      entry = (int'(word) - int'(XCH_ISO_BASE)) / 4;
      if (entry < XCH_ISO_ENTRIES) return m_xiso[entry] | xch_probe;
    end
    return '0;
  endfunction

  // Expected effects of a write that acts in this cycle
  bit x_err;
  logic [NL-1:0] x_align;
  logic [NL-1:0] x_snap;
  logic [NL-1:0] x_cnt_clr;
  logic [4*NL-1:0] x_sticky_clr;
  bit x_table_wr;
  logic [9:0] x_table_entry;
  logic [16:0] x_table_data;
  logic [16:0] x_table_mask;
  bit x_iso_wr;
  bit x_pt_min_wr;
  logic [NL-1:0] x_ofs_write;
  logic [3:0] x_sticky_clear;
  bit x_xch_wr;
  bit x_xch_cnt_clear;
  bit x_prbs_clear;
  bit x_prbs_snap;
  logic [NL-1:0] x_prbs_clr;

  task automatic model_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [15:0] word = addr & 16'hFFFC;
    logic [31:0] merged;
    int link;
    int entry;
    if (word < 16'h0080) begin
      merged = merge(model_read(word), data, strb);
      case (word)
        R_TIM_CFG:
        if (merged[3:0] > 4'd10) x_err = 1'b1;
        else m_phase_adj = merged[3:0];
        R_ORBIT_LEN:
        if (merged[11:0] < 12'd16 || merged[11:0] <= m_bc_load || merged[11:0] <= m_trig_age)
          x_err = 1'b1;
        else m_orbit_len = merged[11:0];
        R_BC_LOAD:
        if (merged[11:0] >= m_orbit_len) x_err = 1'b1;
        else m_bc_load = merged[11:0];
        R_TRIG_AGE:
        if (merged[11:0] >= m_orbit_len) x_err = 1'b1;
        else m_trig_age = merged[11:0];
        R_LINK_CFG:
        if (merged[3:0] == 4'd0) x_err = 1'b1;
        else m_lock_loss = merged[3:0];
        R_CMD:
        if (strb[0]) begin
          if (data[0]) x_align = '1;
          if (data[1]) x_snap = '1;
          x_prbs_clear = data[2];
          x_prbs_snap  = data[3];
        end
        R_STICKY: if (strb[0]) x_sticky_clear = data[3:0];
        R_IRQ_MASK: m_irq_mask = merged[15:0];
        R_XCH_CFG: m_xch_en = merged[1:0];
        R_XCH_CNT: x_xch_cnt_clear = strb != 4'd0;
        R_ISO_PT_MIN: begin
          m_iso_pt_min = merged[3:0];
          x_pt_min_wr  = 1'b1;
        end
        default: ;
      endcase
    end else if (word >= LINK_BASE && word < 16'h2000) begin
      link = (int'(word) - int'(LINK_BASE)) / 32;
      if (link < NL) begin
        case (word - link_addr(
            link, 16'h0
        ))
          O_CFG: begin
            merged = merge(m_lnk_cfg[link], data, strb) & LNK_CFG_FIELDS;
            if ((merged[6:4] != m_lnk_cfg[link][6:4] && lnk_status[9*link+4]) ||
                merged[27:16] >= m_orbit_len)
              x_err = 1'b1;
            else begin
              m_lnk_cfg[link] = merged;
              if (strb[2] || strb[3]) x_ofs_write[link] = 1'b1;  // BCID_OFS 27:16
            end
          end
          O_CMD:
          if (strb[0]) begin
            x_align[link] = data[0];
            x_snap[link]  = data[1];
          end
          O_STICKY: if (strb[0]) x_sticky_clr[4*link+:4] = data[3:0];
          O_COUNT:  if (strb != 4'd0) x_cnt_clr[link] = 1'b1;
          default:  ;
        endcase
      end
    end else if (word >= OVL_BASE && word < 16'h5000) begin
      entry = (int'(word) - int'(OVL_BASE)) / 4;
      if (entry < OVL_ENTRIES) begin
        merged = merge({15'd0, m_table[entry]}, data, strb);
        m_table[entry] = merged[16:0];
        x_table_wr = 1'b1;
        x_table_entry = 10'(entry);
        x_table_data = data[16:0];
        x_table_mask = {{strb[2]}, {8{strb[1]}}, {8{strb[0]}}};
      end
    end else if (word >= XCH_OVL_BASE && word < 16'h5D00) begin
      if (word < XCH_ISO_BASE) begin
        entry = (int'(word) - int'(XCH_OVL_BASE)) / 4;
        if (entry < XCH_OVL_ENTRIES) begin
          m_xov[entry] = merge(m_xov[entry], data, strb) & XCH_ENTRY_FIELDS;
          x_xch_wr = 1'b1;
        end
      end else begin
        entry = (int'(word) - int'(XCH_ISO_BASE)) / 4;
        if (entry < XCH_ISO_ENTRIES) begin
          m_xiso[entry] = merge(m_xiso[entry], data, strb) & XCH_ENTRY_FIELDS;
          x_xch_wr = 1'b1;
        end
      end
      x_table_entry = 10'((int'(word) - int'(ISO_BASE)) / 4);
      x_table_data  = data[16:0];
      x_table_mask  = {{strb[2]}, {8{strb[1]}}, {8{strb[0]}}};
    end else if (word >= ISO_BASE && word < 16'h6000) begin
      // Both tables take the word address of PADDR inside the region.
      entry = (int'(word) - int'(ISO_BASE)) / 4;
      if (word < ISO_SELF_BASE && entry < ISO_ENTRIES) begin
        merged = merge({15'd0, m_iso[entry]}, data, strb);
        m_iso[entry] = merged[16:0];
        x_iso_wr = 1'b1;
      end
      if (word >= ISO_SELF_BASE && entry - 512 < SELF_ENTRIES) begin
        merged = merge({15'd0, m_self[entry-512]}, data, strb);
        m_self[entry-512] = merged[16:0];
        x_iso_wr = 1'b1;
      end
      x_table_entry = 10'(entry);
      x_table_data  = data[16:0];
      x_table_mask  = {{strb[2]}, {8{strb[1]}}, {8{strb[0]}}};
    end
  endtask

  // BUS MONITOR
  // Sampled late in every cycle. The outputs of the cycle are compared with
  // the model, then the model takes the effects of the coming edge. The
  // monitor follows the phase of the transfer itself: a transfer acts in its
  // first access cycle, or in its second after a reset release that found it
  // in its access phase, and completes in the cycle after it acts.
  logic [31:0] read_expect;  // read data the register file registers at this edge
  logic [31:0] read_expect_prev;
  bit m_setup_seen;
  int m_access;  // access cycles of the transfer before this one
  bit m_complete;  // the transfer acted in the last cycle
  bit m_refused;  // and was a refused write
  int n_reads;
  int n_writes;
  int n_refused;
  int n_table_writes;
  int n_table_reads;
  int n_iso_writes;
  int n_iso_reads;
  int n_pt_min_writes;
  bit m_pt_min_due;  // ISO_PT_MIN write completes in this cycle
  int n_align_pulses;
  int n_sticky_collisions;
  int n_xch_writes;
  int n_xch_reads;
  int n_xch_cnt_reads;
  int n_xch_setup_meets;  // bad crossing in the setup cycle of a count clear
  int n_xch_first_meets;  // in its first access cycle
  int n_xch_done_meets;  // and in its completing cycle
  int n_xch_sticky_meets;  // in either cycle of a W1C of its flag
  int n_xch_saturated;  // bad crossings seen by a full count

  task automatic transfer_reset();
    m_setup_seen = 1'b0;
    m_access = 0;
    m_complete = 1'b0;
    m_refused = 1'b0;
  endtask

  initial begin
    model_reset();
    transfer_reset();
    read_expect = '0;
    read_expect_prev = '0;
    forever begin
      @(posedge clk_sys);
      cyc++;
      if (cyc > MAX_CYCLES) fail("watchdog");
      #(CHECK_AT);
      monitor_cycle();
    end
  end

  task automatic monitor_cycle();
    bit act;
    logic [3:0] set;
    logic irq_next;
    logic [NL-1:0] admit_next;
    if (!rst_sys_n) begin
      `CHECK("PREADY and PSLVERR in reset", {apb_pready, apb_pslverr}, 2'b00)
      `CHECK("irq in reset", irq, 1'b0)
      model_reset();
      transfer_reset();
      m_pt_min_due = 1'b0;
      check_config();
      read_expect_prev = '0;
      return;
    end

    x_err = 1'b0;
    x_align = '0;
    x_snap = '0;
    x_cnt_clr = '0;
    x_sticky_clr = '0;
    x_table_wr = 1'b0;
    x_iso_wr = 1'b0;
    x_pt_min_wr = 1'b0;
    x_sticky_clear = 4'd0;
    x_xch_wr = 1'b0;
    x_xch_cnt_clear = 1'b0;
    x_ofs_write = '0;
    x_prbs_clear = 1'b0;
    x_prbs_snap = 1'b0;
    x_prbs_clr = '0;

    `CHECK("irq", irq, m_irq)
    `CHECK("cfg_admit", cfg_admit, m_admit & ~m_ofs_now)
    check_config();
    `CHECK("cfg_xing_trig_age", cfg_xing_trig_age, m_xing_age)
    `CHECK("cfg_xing_orbit_len", cfg_xing_orbit_len, m_xing_orbit)
    if (m_xch_cnt_done && xch_bad != 2'd0) n_xch_done_meets++;

    // Values registered at this edge, from the state before it
    read_expect = model_read(apb_paddr);
    irq_next = |(irq_status() & m_irq_mask);
    admit_next = admit_now() & ~m_ofs_now;
    if (!tim_run) begin
      m_xing_age = m_trig_age;
      m_xing_orbit = m_orbit_len;
      m_age_admit = m_trig_age;
    end else if (tim_phase == 4'd10) begin
      m_xing_age = m_age_admit;
      m_xing_orbit = m_orbit_len;
    end else if (tim_phase == 4'd9) begin
      m_age_admit = m_trig_age;
    end

    // Transfer phase, from the master's signals only
    act = 1'b0;
    `CHECK("PREADY", apb_pready, m_complete)
    `CHECK($sformatf("PSLVERR of a transfer to 0x%04h", apb_paddr), apb_pslverr, m_refused)
    if (m_complete) begin
      if (!apb_pwrite) begin
        n_reads++;
        if ((apb_paddr & 16'hF000) == OVL_BASE) n_table_reads++;
        if ((apb_paddr & 16'hF000) == ISO_BASE) n_iso_reads++;
        if ((apb_paddr & 16'hFF00) == XCH_OVL_BASE) n_xch_reads++;
        if ((apb_paddr & 16'hFFFC) == R_XCH_CNT) n_xch_cnt_reads++;
        `CHECK($sformatf("read data of 0x%04h", apb_paddr), apb_prdata, read_expect_prev)
      end
      m_setup_seen = 1'b0;
      m_access = 0;
    end else if (apb_psel && !apb_penable) begin
      m_setup_seen = 1'b1;
      m_access = 0;
      if (apb_pwrite && (apb_paddr & 16'hFFFC) == R_XCH_CNT && apb_pstrb != 4'd0 &&
          xch_bad != 2'd0)
        n_xch_setup_meets++;
    end else if (apb_psel && apb_penable) begin
      // A read of the rate counter or spy memory window acts one access
      // cycle later.
      act = m_access == (m_setup_seen ? 0 : 1) + (long_read(apb_pwrite, apb_paddr) ? 1 : 0);
      m_access++;
    end
    m_complete = act;
    m_refused  = 1'b0;
    // The table is read back through its own copy of the address, which
    // must agree with the register file in the cycle the transfer acts.
    if (act) `CHECK("table address copy", table_raddr, rbus_ovl_addr)

    if (act && apb_pwrite) begin
      n_writes++;
      model_write(apb_paddr, apb_pwdata, apb_pstrb);
      m_refused = x_err;
      if (x_err) n_refused++;
      if (x_table_wr) n_table_writes++;
      if (x_iso_wr) n_iso_writes++;
      if (x_xch_wr) n_xch_writes++;
      if (x_xch_cnt_clear && xch_bad != 2'd0) n_xch_first_meets++;
    end
    // The new ISO_PT_MIN is on its port in the completing cycle, and the old
    // one still in the cycle the write acts.
    if (m_pt_min_due) begin
      `CHECK("cfg_iso_pt_min in the completing cycle", cfg_iso_pt_min, m_iso_pt_min)
      n_pt_min_writes++;
    end
    m_pt_min_due = x_pt_min_wr && !x_err;
    // PRBS commands act on the links whose PRBS port is set in this cycle
    if (x_prbs_clear) begin
      x_prbs_clr = prbs_links();
      x_cnt_clr  = x_cnt_clr | x_prbs_clr;
    end
    if (x_prbs_snap) x_snap = x_snap | prbs_links();
    `CHECK("reg_align_req", reg_align_req, x_align)
    `CHECK("reg_snap_req", reg_snap_req, x_snap)
    `CHECK("reg_cnt_clr", reg_cnt_clr, x_cnt_clr)
    `CHECK("reg_sticky_clr", reg_sticky_clr, x_sticky_clr)
    `CHECK("reg_prbs_clr", reg_prbs_clr, x_prbs_clr)
    `CHECK("rbus_ovl_wr", rbus_ovl_wr, x_table_wr)
    `CHECK("rbus_iso_wr", rbus_iso_wr, x_iso_wr)
    `CHECK("rbus_xch_wr", rbus_xch_wr, x_xch_wr)
    if (x_xch_wr)
      `CHECK("cross-chip table write", {
             rbus_ovl_addr, rbus_ovl_wdata & rbus_ovl_wmask, rbus_ovl_wmask}, {
             x_table_entry, x_table_data & x_table_mask, x_table_mask})
    if (x_iso_wr)
      `CHECK("isolation table write", {
             rbus_ovl_addr, rbus_ovl_wdata & rbus_ovl_wmask, rbus_ovl_wmask}, {
             x_table_entry, x_table_data & x_table_mask, x_table_mask})
    if (x_table_wr)
      `CHECK("table write", {rbus_ovl_addr, rbus_ovl_wdata & rbus_ovl_wmask, rbus_ovl_wmask},
             {x_table_entry, x_table_data & x_table_mask, x_table_mask})
    n_align_pulses += $countones(reg_align_req);

    // Flag set and clear at the same edge: the set wins
    set = {xch_bad, tim_bcr_orbit_err, tim_bcr_phase_err};
    if ((set & x_sticky_clear) != 4'd0) n_sticky_collisions++;
    if ((set[3:2] & (x_sticky_clear[3:2] | last_sticky_clear)) != 2'd0)
      n_xch_sticky_meets++;
    m_sticky = (m_sticky & ~x_sticky_clear) | set;
    last_sticky_clear = x_sticky_clear[3:2];

    // Exchange error counts: a clear acts at the edge that ends the first
    // access cycle, and a bad crossing of that cycle is counted after it.
    for (int x = 0; x < 2; x++) begin
      if (x_xch_cnt_clear) m_xch_cnt[x] = {15'd0, xch_bad[x]};
      else if (xch_bad[x]) begin
        if (m_xch_cnt[x] == 16'hFFFF) n_xch_saturated++;
        else m_xch_cnt[x]++;
      end
    end
    m_xch_cnt_done = x_xch_cnt_clear;

    // Snapshot before the clear and the count of this edge
    if (x_prbs_snap) m_prbs_snap = {m_prbs_xing, 3'b000};
    if (x_prbs_clear) m_prbs_xing = '0;
    else if (tim_strobe && prbs_links() != '0 && m_prbs_xing != '1) m_prbs_xing++;

    read_expect_prev = read_expect;
    m_irq = irq_next;
    m_admit = admit_next;
    m_ofs_now = x_ofs_write;
    m_lnk_cfg_port = m_lnk_cfg_next;
    m_lnk_cfg_next = m_lnk_cfg;
  endtask

  task automatic check_config();
    `CHECK("cfg_phase_adj", cfg_phase_adj, m_phase_adj)
    `CHECK("cfg_xch_en", cfg_xch_en, m_xch_en)
    `CHECK("cfg_orbit_len", cfg_orbit_len, m_orbit_len)
    `CHECK("cfg_bc_load", cfg_bc_load, m_bc_load)
    `CHECK("cfg_trig_age", cfg_trig_age, m_trig_age)
    `CHECK("cfg_lock_loss", cfg_lock_loss, m_lock_loss)
    `CHECK("cfg_iso_pt_min", cfg_iso_pt_min, m_iso_pt_min)
    for (int l = 0; l < NL; l++) begin
      `CHECK($sformatf("configuration of link %0d", l), {
             cfg_bcid_ofs[12*l+:12],
             cfg_rd_offset[3*l+:3],
             cfg_wr_delay[3*l+:3],
             cfg_auto[l],
             cfg_mask[l]
             }, {
             m_lnk_cfg_port[l][27:16],
             m_lnk_cfg_port[l][10:8],
             m_lnk_cfg_port[l][6:4],
             m_lnk_cfg_port[l][1:0]
             })
      `CHECK($sformatf("PRBS configuration of link %0d", l), {cfg_prbs15[l], cfg_prbs[l]},
             m_lnk_cfg_port[l][3:2])
    end
  endtask

  // DRIVER
  task automatic next_cycle();
    @(posedge clk_sys);
    #(DRIVE_AT);
  endtask

  task automatic idle(int n);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    for (int k = 0; k < n; k++) next_cycle();
  endtask

  // One transfer starting in this cycle. The driver counts the access cycles
  // and flags the wait states of the transfer itself. Hardware sticky sets
  // can be placed in its completing cycle. Bad exchange crossings can be
  // placed in any of its setup, first access and completing cycles.
  bit hw_phase_in_access;
  bit hw_orbit_in_access;
  logic [1:0] xch_in_setup = '0;
  logic [1:0] xch_in_first = '0;
  logic [1:0] xch_in_done = '0;

  task automatic apb_xfer(input bit write, input logic [15:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waits = 0;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = data;
    apb_pstrb = strb;
    apb_pprot = 3'($urandom);
    xch_xfer = xch_in_setup;
    next_cycle();
    apb_penable = 1'b1;
    tim_bcr_phase_err = hw_phase_in_access;
    tim_bcr_orbit_err = hw_orbit_in_access;
    xch_xfer = xch_in_first;
    forever begin
      #(CHECK_AT - DRIVE_AT);
      if (apb_pready) break;
      waits++;
      if (waits > 4) fail("transfer never completes");
      next_cycle();
      xch_xfer = xch_in_done;
    end
    rdata = apb_prdata;
    err   = apb_pslverr;
    // A read of the rate counter or spy memory window waits for the unit's
    // memory read.
    if (waits != (long_read(write, addr) ? 2 : 1))
      fail($sformatf("transfer to 0x%04h took %0d wait states", addr, waits));
    next_cycle();
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    tim_bcr_phase_err = 1'b0;
    tim_bcr_orbit_err = 1'b0;
    hw_phase_in_access = 1'b0;
    hw_orbit_in_access = 1'b0;
    xch_xfer = '0;
    xch_in_setup = '0;
    xch_in_first = '0;
    xch_in_done = '0;
  endtask

  task automatic wr(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                    bit expect_err = 1'b0);
    logic [31:0] unused_rdata;
    bit err;
    apb_xfer(1'b1, addr, data, strb, unused_rdata, err);
    if (err !== expect_err)
      fail($sformatf("write of 0x%08h to 0x%04h strobe %b: PSLVERR %0b", data, addr, strb, err));
  endtask

  task automatic rd(logic [15:0] addr, output logic [31:0] data);
    bit err;
    apb_xfer(1'b0, addr, '0, '0, data, err);
    if (err) fail($sformatf("read of 0x%04h failed", addr));
  endtask

  task automatic rd_expect(logic [15:0] addr, logic [31:0] expect_data);
    logic [31:0] data;
    rd(addr, data);
    if (data !== expect_data)
      fail($sformatf("read of 0x%04h gave 0x%08h, expected 0x%08h", addr, data, expect_data));
  endtask

  // Asynchronous reset in mid-cycle, released just after an edge
  task automatic reset_block(int hold);
    #(realtime'($urandom_range(100, 1500)));
    rst_sys_n = 1'b0;
    for (int k = 0; k < hold; k++) @(posedge clk_sys);
    @(posedge clk_sys);
    #(RELEASE_AT);
    rst_sys_n = 1'b1;
    #(DRIVE_AT - RELEASE_AT);
  endtask

  // CROSSING PHASE
  // Counts through the crossing in every cycle, so that writes meet every
  // phase. With xch_random set, each end reports a bad crossing in cycle 4
  // at random.
  bit xch_random = 1'b0;

  initial begin
    tim_phase = 4'd0;
    forever begin
      @(posedge clk_sys);
      #(DRIVE_AT);
      tim_phase = (tim_phase == 4'd10) ? 4'd0 : tim_phase + 4'd1;
      xch_random_pulse = (xch_random && tim_phase == 4'd4) ? 2'($urandom) : 2'd0;
    end
  end

  // Bad crossings of both ends, one per crossing in cycle 4
  task automatic xch_crossings(int lower, int upper);
    int n = (lower > upper) ? lower : upper;
    for (int c = 0; c < n; c++) begin
      while (tim_phase != 4'd4) next_cycle();
      xch_pulse = {1'(c < upper), 1'(c < lower)};
      next_cycle();
      xch_pulse = '0;
    end
  endtask

  // LINK STATUS STIMULUS
  task automatic random_status();
    tim_run = 1'($urandom);
    tim_bc  = 12'($urandom);
    for (int l = 0; l < NL; l++) begin
      lnk_status[9*l+:9]  = 9'($urandom);
      lnk_sticky[4*l+:4]  = ($urandom_range(3) == 0) ? 4'($urandom) : 4'd0;
      lnk_count[16*l+:16] = 16'($urandom);
      lnk_bcid[14*l+:14]  = 14'($urandom);
      lnk_prbs_status[2*l+:2] = 2'($urandom);
    end
  endtask

  function automatic logic [15:0] random_link_addr();
    return link_addr($urandom_range(NL - 1), 16'(4 * $urandom_range(7)));
  endfunction

  // SCENARIOS
  logic [31:0] unused_data;  // read data compared by the monitor

  task automatic sc_reset_values();
    // Values from the register tables, with the link inputs at zero
    // ID: signature "SM", release 1.2
    rd_expect(R_ID, {16'h534D, 8'd1, 8'd2});
    rd_expect(R_BUILD, BUILD_VALUE);
    rd_expect(R_BUILD2, {11'd0, 5'(TX_START), 6'd0, 10'(NBOUND)});
    rd_expect(R_TIM_CFG, 32'd0);
    rd_expect(R_ORBIT_LEN, 32'd3564);
    rd_expect(R_BC_LOAD, 32'd0);
    rd_expect(R_TRIG_AGE, 32'd0);
    rd_expect(R_LINK_CFG, 32'd4);
    rd_expect(R_TIM_STATUS, 32'd0);
    rd_expect(R_CMD, 32'd0);
    rd_expect(R_STICKY, 32'd0);
    rd_expect(R_IRQ_MASK, 32'd0);
    rd_expect(R_IRQ_STATUS, 32'd0);
    rd_expect(R_ISO_PT_MIN, 32'd0);
    rd_expect(R_XCH_CFG, 32'd0);
    rd_expect(R_XCH_CNT, 32'd0);
    for (int w = 0; w < 4; w++) begin
      rd_expect(R_LINK_UP + 16'(4 * w), 32'd0);
      rd_expect(R_LINK_FLAGGED + 16'(4 * w), 32'd0);
    end
    // The reset configuration admits every link (MASK clear, BCID_OFS equal
    // to TRIG_AGE), so ADMITTED reads one.
    for (int l = 0; l < NL; l++) begin
      rd_expect(link_addr(l, O_CFG), 32'h0000_0542);
      rd_expect(link_addr(l, O_CMD), 32'd0);
      rd_expect(link_addr(l, O_STATUS), 32'h0000_0040);
      rd_expect(link_addr(l, O_STICKY), 32'd0);
      rd_expect(link_addr(l, O_COUNT), 32'd0);
      rd_expect(link_addr(l, O_BCID), 32'd0);
    end
    for (int e = 0; e < OVL_ENTRIES; e++) rd_expect(ovl_addr(e), 32'd0);
    for (int e = 0; e < ISO_ENTRIES; e++) rd_expect(iso_addr(e), 32'd0);
    for (int e = 0; e < SELF_ENTRIES; e++) rd_expect(self_addr(e), 32'd0);
    for (int e = 0; e < XCH_OVL_ENTRIES; e++) rd_expect(xov_addr(e), 32'd0);
    for (int e = 0; e < XCH_ISO_ENTRIES; e++) rd_expect(xiso_addr(e), 32'd0);
    // every other global address
    for (int a = 0; a < 16'h80; a += 4) rd(16'(a), unused_data);
  endtask

  task automatic sc_access_types();
    logic [31:0] value;
    // RW registers take legal values and read them back
    for (int k = 0; k < 20; k++) begin
      value = 32'($urandom_range(10));
      wr(R_TIM_CFG, value | 32'hFFFF_FFF0);
      rd_expect(R_TIM_CFG, value);
      wr(R_IRQ_MASK, 32'($urandom));
      wr(R_LINK_CFG, 32'($urandom_range(1, 15)) | 32'hABCD_0000);
      wr(R_ORBIT_LEN, 32'($urandom_range(100, 4095)));
      wr(R_BC_LOAD, 32'($urandom_range(99)));
      wr(R_TRIG_AGE, 32'($urandom_range(99)));
    end
    // RO and WO registers ignore writes without an error
    foreach (value_list[i]) wr(value_list[i], 32'hFFFF_FFFF);
    rd_expect(R_ID, ID_VALUE);
    rd_expect(R_CMD, 32'd0);
    for (int l = 0; l < NL; l++) begin
      wr(link_addr(l, O_STATUS), 32'hFFFF_FFFF);
      wr(link_addr(l, O_BCID), 32'hFFFF_FFFF);
      rd_expect(link_addr(l, O_CMD), 32'd0);
    end
    // W1C of the global flags
    tim_bcr_phase_err = 1'b1;
    tim_bcr_orbit_err = 1'b1;
    next_cycle();
    tim_bcr_phase_err = 1'b0;
    tim_bcr_orbit_err = 1'b0;
    rd_expect(R_STICKY, 32'd3);
    wr(R_STICKY, 32'd1);
    rd_expect(R_STICKY, 32'd2);
    wr(R_STICKY, 32'd2, 4'b1110);
    rd_expect(R_STICKY, 32'd2);
    wr(R_STICKY, 32'hFFFF_FFFF);
    rd_expect(R_STICKY, 32'd0);
  endtask

  logic [15:0] value_list[5] = '{R_ID, R_BUILD, R_BUILD2, R_TIM_STATUS, R_IRQ_STATUS};

  task automatic sc_w1c_collision();
    for (int k = 0; k < 4; k++) begin
      tim_bcr_phase_err = 1'b1;
      tim_bcr_orbit_err = 1'b1;
      next_cycle();
      tim_bcr_phase_err = 1'b0;
      tim_bcr_orbit_err = 1'b0;
      rd_expect(R_STICKY, 32'd3);
      // clear both while the hardware sets one of them in the same cycle
      hw_phase_in_access = k[0];
      hw_orbit_in_access = !k[0];
      wr(R_STICKY, 32'd3);
      rd_expect(R_STICKY, k[0] ? 32'd1 : 32'd2);
      hw_phase_in_access = 1'b1;
      hw_orbit_in_access = 1'b1;
      wr(R_STICKY, 32'd3);
      rd_expect(R_STICKY, 32'd3);
      wr(R_STICKY, 32'd3);
      rd_expect(R_STICKY, 32'd0);
    end
  endtask

  task automatic sc_refusals();
    int link;
    wr(R_ORBIT_LEN, 32'd3564);
    wr(R_BC_LOAD, 32'd0);
    wr(R_TRIG_AGE, 32'd0);
    // PHASE_ADJ above 10
    wr(R_TIM_CFG, 32'd7);
    for (int v = 11; v < 16; v++) wr(R_TIM_CFG, 32'(v), 4'hF, 1'b1);
    wr(R_TIM_CFG, 32'd10);
    rd_expect(R_TIM_CFG, 32'd10);
    // ORBIT_LEN below 16, or not above BC_LOAD and TRIG_AGE
    wr(R_ORBIT_LEN, 32'd15, 4'hF, 1'b1);
    wr(R_ORBIT_LEN, 32'd0, 4'hF, 1'b1);
    wr(R_ORBIT_LEN, 32'd16);
    wr(R_BC_LOAD, 32'd15);
    wr(R_BC_LOAD, 32'd16, 4'hF, 1'b1);
    wr(R_TRIG_AGE, 32'd16, 4'hF, 1'b1);
    wr(R_ORBIT_LEN, 32'd200);
    wr(R_BC_LOAD, 32'd100);
    wr(R_ORBIT_LEN, 32'd100, 4'hF, 1'b1);
    wr(R_ORBIT_LEN, 32'd101);
    wr(R_TRIG_AGE, 32'd100);
    wr(R_BC_LOAD, 32'd0);
    wr(R_ORBIT_LEN, 32'd100, 4'hF, 1'b1);
    wr(R_TRIG_AGE, 32'd101, 4'hF, 1'b1);
    wr(R_TRIG_AGE, 32'd0);
    rd_expect(R_ORBIT_LEN, 32'd101);
    // The rule looks at the merged value: byte 1 alone makes 0x100 + 0x65
    wr(R_ORBIT_LEN, 32'h0000_0000, 4'b0010);
    rd_expect(R_ORBIT_LEN, 32'd101);
    wr(R_BC_LOAD, 32'h0000_0065, 4'b0001, 1'b1);
    wr(R_ORBIT_LEN, 32'h0000_0F00, 4'b0010);
    rd_expect(R_ORBIT_LEN, 32'h0F65);
    wr(R_ORBIT_LEN, 32'd3564);
    // LOCK_LOSS zero
    wr(R_LINK_CFG, 32'd4);
    wr(R_LINK_CFG, 32'd0, 4'hF, 1'b1);
    wr(R_LINK_CFG, 32'hFFFF_FF00, 4'hF, 1'b1);
    wr(R_LINK_CFG, 32'd0, 4'b1110);
    rd_expect(R_LINK_CFG, 32'd4);
    // WR_DELAY change while ALIGN_BUSY, and BCID_OFS not below ORBIT_LEN
    link = $urandom_range(NL - 1);
    wr(link_addr(link, O_CFG), 32'h0000_0552);
    lnk_status[9*link+4] = 1'b1;
    wr(link_addr(link, O_CFG), 32'h0000_0562, 4'hF, 1'b1);
    wr(link_addr(link, O_CFG), 32'h0000_0560, 4'b0001, 1'b1);
    wr(link_addr(link, O_CFG), 32'h0123_0753, 4'b1110);
    rd_expect(link_addr(link, O_CFG), 32'h0123_0752);
    lnk_status[9*link+4] = 1'b0;
    wr(link_addr(link, O_CFG), 32'h0000_0562);
    wr(R_ORBIT_LEN, 32'd500);
    wr(link_addr(link, O_CFG), 32'h01F4_0562, 4'hF, 1'b1);
    wr(link_addr(link, O_CFG), 32'h01F3_0562);
    wr(link_addr(link, O_CFG), 32'h0FFF_0000, 4'b1000, 1'b1);
    rd_expect(link_addr(link, O_CFG), 32'h01F3_0562);
    wr(R_ORBIT_LEN, 32'd3564);
  endtask

  task automatic sc_strobes();
    logic [31:0] data;
    int link;
    int entry;
    for (int k = 0; k < 200; k++) begin
      data  = $urandom;
      link  = $urandom_range(NL - 1);
      entry = $urandom_range(OVL_ENTRIES - 1);
      case ($urandom_range(
          8
      ))
        0: wr(R_IRQ_MASK, data, 4'($urandom));
        1: wr(link_addr(link, O_CFG), data & 32'h00FF_FFFF, 4'($urandom));
        2: wr(ovl_addr(entry), data, 4'($urandom));
        3: wr(iso_addr($urandom_range(ISO_ENTRIES - 1)), data, 4'($urandom));
        4: wr(self_addr($urandom_range(SELF_ENTRIES - 1)), data, 4'($urandom));
        5: wr(R_ISO_PT_MIN, data, 4'($urandom));
        6: wr(R_XCH_CFG, data, 4'($urandom));
        7:
        wr(($urandom_range(1) != 0) ? xov_addr($urandom_range(XCH_OVL_ENTRIES - 1)) :
               xiso_addr($urandom_range(XCH_ISO_ENTRIES - 1)), data, 4'($urandom));
        default: wr(R_TIM_CFG, data & 32'hFFFF_FFF7, 4'($urandom));
      endcase
    end
    // commands and flags with the strobe of byte 0 low do nothing
    wr(R_CMD, 32'h3, 4'b1110);
    for (int l = 0; l < NL; l++) begin
      wr(link_addr(l, O_CMD), 32'h3, 4'b1110);
      wr(link_addr(l, O_STICKY), 32'hF, 4'b1110);
      wr(link_addr(l, O_COUNT), 32'hFFFF, 4'b0000);
    end
  endtask

  // ISOLATION REGISTERS
  // Values named here come from the register tables. The monitor also checks
  // every access against the model.
  task automatic sc_isolation();
    int last_iso;
    int last_self;
    last_iso = (NBOUND - 1) * ISO_PAIRS + ISO_PAIRS - 1;
    last_self = ISO_SELF + ISO_SELF - 1;  // last endcap entry
    // ISO_PT_MIN holds bits 3:0, and nothing is refused
    for (int v = 0; v < 16; v++) begin
      wr(R_ISO_PT_MIN, 32'hFFFF_FFF0 | 32'(v));
      rd_expect(R_ISO_PT_MIN, 32'(v));
    end
    wr(R_ISO_PT_MIN, 32'h0000_0005);
    wr(R_ISO_PT_MIN, 32'h0000_000A, 4'b1110);
    rd_expect(R_ISO_PT_MIN, 32'h0000_0005);
    wr(R_ISO_PT_MIN, 32'hFFFF_FF0C, 4'b0001);
    rd_expect(R_ISO_PT_MIN, 32'h0000_000C);
    wr(R_ISO_PT_MIN, 32'h0000_0000, 4'b0000);
    rd_expect(R_ISO_PT_MIN, 32'h0000_000C);
    wr(R_ISO_PT_MIN, 32'h0000_0000);
    rd_expect(R_ISO_PT_MIN, 32'h0000_0000);

    // Entries hold bits 16:0, and the first and last entry of each table sit
    // where the map puts them.
    wr(16'h5000, 32'hFFFF_FFFF);
    rd_expect(16'h5000, 32'h0001_FFFF);
    wr(16'h5000 + 16'(4 * last_iso), 32'h0001_2345);
    rd_expect(16'h5000 + 16'(4 * last_iso), 32'h0001_2345);
    wr(16'h5800, 32'h0000_A55A);
    rd_expect(16'h5800, 32'h0000_A55A);
    wr(16'h5800 + 16'(4 * last_self), 32'hFFFE_6789);
    rd_expect(16'h5800 + 16'(4 * last_self), 32'h0000_6789);
    rd_expect(16'h5000, 32'h0001_FFFF);
    // Byte strobes change only the bytes under them.
    wr(16'h5800 + 16'(4 * last_self), 32'h0001_0000, 4'b0100);
    rd_expect(16'h5800 + 16'(4 * last_self), 32'h0001_6789);
    wr(16'h5800 + 16'(4 * last_self), 32'h0000_1200, 4'b1010);
    rd_expect(16'h5800 + 16'(4 * last_self), 32'h0001_1289);
    wr(16'h5000, 32'h0000_0000, 4'b1001);
    rd_expect(16'h5000, 32'h0001_FF00);

    // Every entry of both tables with random data, then random strobes
    for (int e = 0; e < ISO_ENTRIES; e++) wr(iso_addr(e), $urandom);
    for (int e = 0; e < SELF_ENTRIES; e++) wr(self_addr(e), $urandom);
    for (int e = 0; e < ISO_ENTRIES; e++) rd(iso_addr(e), unused_data);
    for (int e = 0; e < SELF_ENTRIES; e++) rd(self_addr(e), unused_data);
    for (int m = 0; m < 16; m++) begin
      for (int e = 0; e < ISO_ENTRIES; e += 1 + m) wr(iso_addr(e), $urandom, 4'(m));
      for (int e = 0; e < SELF_ENTRIES; e++) wr(self_addr(e), $urandom, 4'(m));
    end
    for (int e = 0; e < ISO_ENTRIES; e++) rd(iso_addr(e), unused_data);
    for (int e = 0; e < SELF_ENTRIES; e++) rd(self_addr(e), unused_data);

    // A reset clears both tables and ISO_PT_MIN.
    wr(R_ISO_PT_MIN, 32'h0000_0009);
    reset_block($urandom_range(0, 3));
    rd_expect(R_ISO_PT_MIN, 32'd0);
    for (int e = 0; e < ISO_ENTRIES; e++) rd_expect(iso_addr(e), 32'd0);
    for (int e = 0; e < SELF_ENTRIES; e++) rd_expect(self_addr(e), 32'd0);
  endtask

  // EXCHANGE REGISTERS
  // Values named here come from the register tables and the rules for
  // requests that meet. The monitor also checks every access and cycle
  // against the model.
  task automatic sc_exchange();
    int strobes_before;
    int iso_before;
    logic [15:0] last_ovl;
    logic [15:0] last_iso;
    last_ovl = xov_addr(XCH_OVL_ENTRIES - 1);
    last_iso = xiso_addr(XCH_ISO_ENTRIES - 1);
    lnk_sticky = '0;
    wr(R_STICKY, 32'hF);
    wr(R_XCH_CNT, 32'd0);

    // XCH_CFG holds XL_EN 0 and XU_EN 1, on the cfg_xch_en port too
    for (int v = 0; v < 4; v++) begin
      wr(R_XCH_CFG, 32'hFFFF_FFFC | 32'(v));
      rd_expect(R_XCH_CFG, 32'(v));
      if (cfg_xch_en !== 2'(v)) fail($sformatf("cfg_xch_en %b after XCH_CFG %0d", cfg_xch_en, v));
    end
    wr(R_XCH_CFG, 32'h0000_0000, 4'b1110);
    rd_expect(R_XCH_CFG, 32'd3);
    wr(R_XCH_CFG, 32'hFFFF_FF01, 4'b0001);
    rd_expect(R_XCH_CFG, 32'd1);
    wr(R_XCH_CFG, 32'h0000_0002, 4'b0000);
    rd_expect(R_XCH_CFG, 32'd1);
    wr(R_XCH_CFG, 32'h0000_0002);
    rd_expect(R_XCH_CFG, 32'd2);

    // XCH_CNT counts the bad crossings of the lower end in 15:0 and of the
    // upper end in 31:16. A write with a strobe set clears both, and one with
    // every strobe low changes nothing.
    xch_crossings(5, 3);
    rd_expect(R_XCH_CNT, {16'd3, 16'd5});
    rd_expect(R_STICKY, 32'h0000_000C);
    wr(R_XCH_CNT, 32'hFFFF_FFFF, 4'b0000);
    rd_expect(R_XCH_CNT, {16'd3, 16'd5});
    wr(R_XCH_CNT, 32'd0, 4'b0100);
    rd_expect(R_XCH_CNT, 32'd0);

    // Saturation at 65535. The bad-crossing input is held high here, one
    // count per cycle, so the limit is reached in a short run. A read while
    // it counts is checked by the monitor.
    xch_pulse = 2'b11;
    repeat (65400) next_cycle();
    xch_pulse = 2'b01;
    rd(R_XCH_CNT, unused_data);
    repeat (300) next_cycle();
    xch_pulse = 2'b00;
    rd_expect(R_XCH_CNT, {16'd65400, 16'hFFFF});
    xch_crossings(0, 134);
    rd_expect(R_XCH_CNT, {16'd65534, 16'hFFFF});
    xch_crossings(0, 1);
    rd_expect(R_XCH_CNT, 32'hFFFF_FFFF);
    xch_crossings(3, 3);
    rd_expect(R_XCH_CNT, 32'hFFFF_FFFF);
    wr(R_XCH_CNT, 32'd0, 4'b0001);
    rd_expect(R_XCH_CNT, 32'd0);

    // A clear meeting bad crossings, in every placement on both ends. The
    // count is cleared at the edge that ends the first access cycle, so a
    // bad crossing of the setup cycle goes with the old count, and one of the
    // first access or the completing cycle is counted after the clear. Each
    // sets its flag.
    for (int k = 0; k < 64; k++) begin
      logic [1:0] setup;
      logic [1:0] first;
      logic [1:0] done;
      logic [15:0] want[2];
      {done, first, setup} = 6'(k);
      for (int x = 0; x < 2; x++) want[x] = 16'(first[x]) + 16'(done[x]);
      wr(R_XCH_CNT, 32'd0);
      xch_crossings(2, 4);
      wr(R_STICKY, 32'hF);
      rd_expect(R_STICKY, 32'd0);
      rd_expect(R_XCH_CNT, {16'd4, 16'd2});
      xch_in_setup = setup;
      xch_in_first = first;
      xch_in_done = done;
      wr(R_XCH_CNT, 32'd0);
      rd_expect(R_XCH_CNT, {want[1], want[0]});
      rd_expect(R_STICKY, {28'd0, setup | first | done, 2'b00});
    end

    // STICKY.XL_ERR and XU_ERR: set by a bad crossing, cleared by a W1C on
    // byte 0, and kept set by a bad crossing in the first access or the
    // completing cycle of the clear. One in the setup cycle is cleared.
    wr(R_STICKY, 32'hF);
    xch_crossings(1, 0);
    rd_expect(R_STICKY, 32'h4);
    xch_crossings(0, 1);
    rd_expect(R_STICKY, 32'hC);
    wr(R_STICKY, 32'h4);
    rd_expect(R_STICKY, 32'h8);
    wr(R_STICKY, 32'h8, 4'b1110);
    rd_expect(R_STICKY, 32'h8);
    wr(R_STICKY, 32'h8);
    rd_expect(R_STICKY, 32'h0);
    for (int k = 0; k < 3; k++) begin
      xch_crossings(1, 1);
      rd_expect(R_STICKY, 32'hC);
      xch_in_first = (k != 1) ? 2'b11 : 2'b00;
      xch_in_done = (k != 0) ? 2'b11 : 2'b00;
      wr(R_STICKY, 32'hC);
      rd_expect(R_STICKY, 32'hC);
      wr(R_STICKY, 32'hC);
      rd_expect(R_STICKY, 32'h0);
    end
    xch_crossings(1, 1);
    xch_in_done = 2'b01;
    wr(R_STICKY, 32'hC);
    rd_expect(R_STICKY, 32'h4);
    for (int k = 0; k < 64; k++) begin
      logic [1:0] setup;
      logic [1:0] first;
      logic [1:0] done;
      {done, first, setup} = 6'(k);
      wr(R_STICKY, 32'hF);
      xch_crossings(1, 1);
      rd_expect(R_STICKY, 32'hC);
      xch_in_setup = setup;
      xch_in_first = first;
      xch_in_done = done;
      wr(R_STICKY, 32'hC);
      rd_expect(R_STICKY, {28'd0, first | done, 2'b00});
    end

    // IRQ_STATUS bits 11 and 12 and their mask bits, of the 16 mask bits
    wr(R_STICKY, 32'hF);
    wr(R_IRQ_MASK, 32'hFFFF_FFFF);
    rd_expect(R_IRQ_MASK, 32'h0000_FFFF);
    wr(R_IRQ_MASK, 32'h0000_0800);
    rd_expect(R_IRQ_STATUS, 32'h0);
    xch_crossings(0, 1);
    idle(2);
    rd_expect(R_IRQ_STATUS, 32'h0000_1000);
    if (irq !== 1'b0) fail("irq from XU_ERR with only XL_ERR enabled");
    xch_crossings(1, 0);
    idle(2);
    rd_expect(R_IRQ_STATUS, 32'h0000_1800);
    if (irq !== 1'b1) fail("no irq from XL_ERR");
    wr(R_IRQ_MASK, 32'h0000_1000);
    wr(R_STICKY, 32'h4);
    idle(2);
    if (irq !== 1'b1) fail("no irq from XU_ERR");
    wr(R_STICKY, 32'h8);
    idle(2);
    rd_expect(R_IRQ_STATUS, 32'h0);
    if (irq !== 1'b0) fail("irq after both exchange flags were cleared");
    wr(R_IRQ_MASK, 32'h0);

    // Cross-chip entries hold ROI_LOCAL 7:0 and EN 16. The first and last
    // entry of each table sit where the map puts them, and each write of an
    // entry is one strobe of rbus_xch_wr and none of rbus_iso_wr.
    strobes_before = n_xch_strobes;
    iso_before = n_iso_strobes;
    wr(16'h5C00, 32'hFFFF_FFFF);
    rd_expect(16'h5C00, 32'h0001_00FF);
    wr(16'h5C00 + 16'(4 * (XCH_OVL_ENTRIES - 1)), 32'h0001_2345);
    rd_expect(last_ovl, 32'h0001_0045);
    wr(16'h5C80, 32'h0000_00A5);
    rd_expect(16'h5C80, 32'h0000_00A5);
    wr(16'h5C80 + 16'(4 * (XCH_ISO_ENTRIES - 1)), 32'hFFFE_0077);
    rd_expect(last_iso, 32'h0000_0077);
    rd_expect(16'h5C00, 32'h0001_00FF);
    if (n_xch_strobes != strobes_before + 4) fail("cross-chip entry writes are not one strobe each");
    // Byte strobes change only the bytes under them.
    wr(last_ovl, 32'h0000_0000, 4'b0100);
    rd_expect(last_ovl, 32'h0000_0045);
    wr(last_ovl, 32'h0001_00BB, 4'b1010);
    rd_expect(last_ovl, 32'h0000_0045);
    wr(last_ovl, 32'h0001_00BB, 4'b0101);
    rd_expect(last_ovl, 32'h0001_00BB);
    // Every entry, at the address of its end, boundary and entry
    for (int x = 0; x < 2; x++) begin
      for (int k = 0; k < 4; k++) begin
        for (int e = 0; e < OVL_PAIRS; e++)
        wr(16'h5C00 + 16'(4 * ((4 * x + k) * OVL_PAIRS + e)), $urandom);
        for (int e = 0; e < ISO_PAIRS; e++)
        wr(16'h5C80 + 16'(4 * ((4 * x + k) * ISO_PAIRS + e)), $urandom);
      end
    end
    for (int e = 0; e < XCH_OVL_ENTRIES; e++) rd(xov_addr(e), unused_data);
    for (int e = 0; e < XCH_ISO_ENTRIES; e++) rd(xiso_addr(e), unused_data);
    // The words between and after the entries read zero and ignore writes.
    strobes_before = n_xch_strobes;
    for (int a = 'h5C00; a < 'h5D00; a += 4) begin
      if (a < int'(xov_addr(XCH_OVL_ENTRIES)) || a >= 'h5C80 && a < int'(xiso_addr(XCH_ISO_ENTRIES)))
        continue;
      wr(16'(a), 32'hFFFF_FFFF);
      rd_expect(16'(a), 32'd0);
    end
    if (n_xch_strobes != strobes_before) fail("a write outside the cross-chip entries strobed rbus_xch_wr");
    if (n_iso_strobes != iso_before) fail("a cross-chip write strobed rbus_iso_wr");
    // PRDATA takes all 32 bits of the read-back.
    wr(16'h5C00, 32'h0001_00FF);
    xch_probe = 32'hFFFE_FF00;
    rd_expect(16'h5C00, 32'hFFFF_FFFF);
    rd(last_iso, unused_data);
    xch_probe = '0;

    // A reset clears XCH_CFG, XCH_CNT, the flags and the entries.
    wr(R_XCH_CFG, 32'd3);
    xch_crossings(2, 1);
    reset_block($urandom_range(0, 3));
    rd_expect(R_XCH_CFG, 32'd0);
    rd_expect(R_XCH_CNT, 32'd0);
    rd_expect(R_STICKY, 32'd0);
    for (int e = 0; e < XCH_OVL_ENTRIES; e++) rd_expect(xov_addr(e), 32'd0);
    for (int e = 0; e < XCH_ISO_ENTRIES; e++) rd_expect(xiso_addr(e), 32'd0);
  endtask

  task automatic sc_unmapped();
    logic [15:0] addr;
    logic [31:0] data;
    logic [15:0] holes[] = '{
        16'h000C,
        16'h002C,
        16'h003C,
        16'h0074,
        16'h0078,
        16'h007C,
        16'h0080,
        16'h0FFC,
        16'h2000,
        16'h3FFC,
        16'h6000,
        16'h8000,
        16'hFFFC
    };
    logic [15:0] edges[] = '{
        iso_addr(ISO_ENTRIES),
        16'h57FC,
        self_addr(SELF_ENTRIES),
        16'h5BFC,
        xov_addr(XCH_OVL_ENTRIES),
        16'h5C7C,
        xiso_addr(XCH_ISO_ENTRIES),
        16'h5CFC,
        16'h5D00,
        16'h5FFC
    };
    foreach (holes[i]) begin
      wr(holes[i], 32'hFFFF_FFFF);
      rd_expect(holes[i], 32'd0);
    end
    for (int l = 0; l < NL; l++) begin
      wr(link_addr(l, 16'h18), 32'hFFFF_FFFF);
      rd_expect(link_addr(l, 16'h1C), 32'd0);
    end
    for (int l = NL; l < 128; l += 7) begin
      for (int o = 0; o < 32; o += 4) begin
        wr(link_addr(l, 16'(o)), 32'hFFFF_FFFF);
        rd_expect(link_addr(l, 16'(o)), 32'd0);
      end
    end
    for (int e = OVL_ENTRIES; e < 1024; e += 37) begin
      wr(ovl_addr(e), 32'hFFFF_FFFF);
      rd_expect(ovl_addr(e), 32'd0);
    end
    // Past the end of each isolation table, up to the end of its half
    for (int e = ISO_ENTRIES; e < 512; e += 23) begin
      wr(iso_addr(e), 32'hFFFF_FFFF);
      rd_expect(iso_addr(e), 32'd0);
    end
    for (int e = SELF_ENTRIES; e < 256; e += 29) begin
      wr(self_addr(e), 32'hFFFF_FFFF);
      rd_expect(self_addr(e), 32'd0);
    end
    foreach (edges[i]) begin
      wr(edges[i], 32'hFFFF_FFFF);
      rd_expect(edges[i], 32'd0);
    end
    for (int k = 0; k < 200; k++) begin
      addr = 16'($urandom) & 16'hFFFC;
      if (addr < 16'h0080 || addr >= 16'h1000 && addr < 16'h2000 || addr >= 16'h4000 &&
          addr < 16'h6000)
        continue;
      wr(addr, $urandom);
      rd(addr, data);
      if (data != 32'd0) fail($sformatf("unmapped 0x%04h reads 0x%08h", addr, data));
    end
  endtask

  task automatic sc_fan_out();
    int link;
    // The monitor compares every pulse with the model. These checks count
    // the pulses of ALIGN_ALL and SNAP_ALL directly as well.
    int pulses_before = n_align_pulses;
    wr(R_CMD, 32'd1);
    idle(2);
    if (n_align_pulses != pulses_before + NL) fail("ALIGN_ALL did not pulse every link once");
    wr(R_CMD, 32'd2);
    wr(R_CMD, 32'd3);
    for (int k = 0; k < 50; k++) begin
      link = $urandom_range(NL - 1);
      wr(link_addr(link, O_CMD), 32'($urandom_range(3)));
      wr(link_addr(link, O_STICKY), 32'($urandom));
      wr(link_addr(link, O_COUNT), 32'($urandom), 4'($urandom_range(1, 15)));
    end
  endtask

  // PRBS commands and the time base. The monitor checks every pulse and read
  // against the model, and the counts here check the model itself.
  task automatic sc_prbs();
    logic [31:0] data;
    int strobes;
    tim_run = 1'b1;
    for (int l = 0; l < NL; l++) wr(link_addr(l, O_CFG), LNK_CFG_RESET);
    wr(R_CMD, 32'h4);
    idle(30);
    rd(R_PRBS_TIME_LO, unused_data);
    wr(R_CMD, 32'h8);
    rd_expect(R_PRBS_TIME_LO, 32'd0);
    wr(link_addr(0, O_CFG), 32'h0000_0546);
    wr(link_addr(NL - 1, O_CFG), 32'h0000_054E);
    wr(R_CMD, 32'h4);
    strobes = 0;
    for (int c = 0; c < 200; c++) begin
      next_cycle();
      if (tim_strobe) strobes++;
    end
    wr(R_CMD, 32'hC);
    rd(R_PRBS_TIME_LO, data);
    if (data < 32'(8 * strobes) || data > 32'(8 * strobes + 16))
      fail($sformatf("PRBS_TIME_LO %0d after %0d strobes", data, strobes));
    rd_expect(R_PRBS_TIME_HI, 32'd0);
    for (int k = 0; k < 20; k++) begin
      wr(R_CMD, 32'($urandom_range(15)));
      wr(link_addr($urandom_range(NL - 1), O_CFG), {20'h00005, 8'h4, 2'($urandom), 2'b10});
      idle($urandom_range(1, 30));
      rd(R_PRBS_TIME_LO, unused_data);
      rd(R_PRBS_TIME_HI, unused_data);
    end
    for (int l = 0; l < NL; l++) wr(link_addr(l, O_CFG), LNK_CFG_RESET);
  endtask

  task automatic sc_status();
    int link;
    for (int k = 0; k < 40; k++) begin
      random_status();
      wr(R_IRQ_MASK, 32'($urandom));
      next_cycle();
      for (int w = 0; w < 4; w++) begin
        rd(R_LINK_UP + 16'(4 * w), unused_data);
        rd(R_LINK_FLAGGED + 16'(4 * w), unused_data);
      end
      rd(R_IRQ_STATUS, unused_data);
      rd(R_TIM_STATUS, unused_data);
      for (int j = 0; j < 8; j++) begin
        link = $urandom_range(NL - 1);
        rd(link_addr(link, O_STATUS), unused_data);
        rd(link_addr(link, O_STICKY), unused_data);
        rd(link_addr(link, O_COUNT), unused_data);
        rd(link_addr(link, O_BCID), unused_data);
      end
      // admission follows MASK and BCID_OFS against TRIG_AGE
      link = $urandom_range(NL - 1);
      lnk_status[9*link+4] = 1'b0;
      wr(link_addr(link, O_CFG), {
         4'd0, 12'($urandom_range(3)), 5'd0, 3'd5, 1'b0, 3'd4, 2'd0, 1'b1, 1'($urandom)});
      wr(R_TRIG_AGE, 32'($urandom_range(3)));
      rd(link_addr(link, O_STATUS), unused_data);
    end
  endtask

  // A transfer held over a reset that is asserted in its access cycle cut
  // (cut 1 is the completing cycle, with PREADY high). After the release the
  // transfer takes its address again and completes in its third access cycle.
  task automatic xfer_over_reset(input bit write, input logic [15:0] addr, input logic [31:0] data,
                                 input int cut, input bit expect_err, output logic [31:0] rdata);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = data;
    apb_pstrb = 4'hF;
    next_cycle();
    apb_penable = 1'b1;
    for (int k = 0; k < cut; k++) next_cycle();
    reset_block($urandom_range(0, 3));
    for (int k = 0; k < 3; k++) begin
      #(CHECK_AT - DRIVE_AT);
      if (apb_pready !== (k == 2))
        fail($sformatf("PREADY %0b in access cycle %0d after the release", apb_pready, k));
      if (apb_pslverr !== (k == 2 && expect_err))
        fail($sformatf("PSLVERR %0b in access cycle %0d after the release", apb_pslverr, k));
      rdata = apb_prdata;
      next_cycle();
    end
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic sc_reset_cases();
    logic [31:0] data;
    // Writes and reads hit by a reset in either access cycle. The reset
    // values are back after the release, and the held transfer is served.
    for (int k = 0; k < 12; k++) begin
      wr(R_IRQ_MASK, 32'h3F);
      wr(R_TIM_CFG, 32'd9);
      case (k % 3)
        0: begin
          xfer_over_reset(1'b1, R_IRQ_MASK, 32'h15, k % 2, 1'b0, data);
          rd_expect(R_IRQ_MASK, 32'h15);
        end
        1: begin
          xfer_over_reset(1'b1, R_TIM_CFG, 32'd11, k % 2, 1'b1, data);
          rd_expect(R_TIM_CFG, 32'd0);
        end
        default: begin
          xfer_over_reset(1'b0, (k % 2 == 0) ? R_TIM_CFG : ovl_addr(k), 32'd0, k % 2, 1'b0, data);
          if (data !== 32'd0) fail("read over reset did not return the reset value");
        end
      endcase
      rd_expect(R_IRQ_MASK, (k % 3 == 0) ? 32'h15 : 32'd0);
    end

    // Transfers whose setup phase is the first cycle after the release
    for (int k = 0; k < 8; k++) begin
      wr(R_TRIG_AGE, 32'($urandom_range(1, 100)));
      random_status();
      reset_block($urandom_range(0, 3));
      case (k % 4)
        0: rd_expect(R_TRIG_AGE, 32'd0);
        1: wr(R_TRIG_AGE, 32'd5);
        2: wr(R_CMD, 32'd1);
        default: wr(R_TIM_CFG, 32'd11, 4'hF, 1'b1);
      endcase
      rd(R_TRIG_AGE, unused_data);
    end
  endtask

  // ENGINE AND APB WRITES OF ONE LINK
  // The engine-write inputs are tied off in the instantiation, so this
  // scenario forces them and releases them at its end. An engine write
  // presented in a cycle reaches the configuration ports at the edge that
  // ends it. An APB write reaches them at the edge that ends its completing
  // cycle, so that cycle is where the two meet, and the engine write of that
  // cycle is lost. Every engine write here enables all four fields.
  logic eng_wr = 1'b0;
  logic [6:0] eng_link = '0;
  logic eng_mask = 1'b0;
  logic [2:0] eng_delay = '0;
  logic [2:0] eng_offset = '0;
  logic [11:0] eng_bofs = '0;
  int n_eng_writes;
  int n_eng_lost;

  function automatic logic [31:0] eng_apply(logic [31:0] cfg);
    cfg[0] = eng_mask;
    cfg[6:4] = eng_delay;
    cfg[10:8] = eng_offset;
    cfg[27:16] = eng_bofs;
    return cfg;
  endfunction

  // Engine write of one link in cycle at of an APB write of another or the
  // same link (0 setup, 1 first access, 2 completing, 3 the cycle after).
  // BCID_OFS stays above TRIG_AGE, so neither link is admitted.
  task automatic eng_meet(int apb_link, int engine_link, logic [3:0] strb, int at);
    logic [31:0] old_apb;
    logic [31:0] old_engine;
    logic [31:0] data;
    logic [31:0] merged;
    logic [31:0] want_apb;
    logic [31:0] want_engine;
    bit same;
    same = apb_link == engine_link;
    lnk_status[9*apb_link+4] = 1'b0;
    lnk_status[9*engine_link+4] = 1'b0;
    old_apb = {4'd0, 12'(100 + apb_link), 5'd0, 3'd2, 1'b0, 3'd3, 2'b00, 1'b1, 1'b0};
    old_engine = {4'd0, 12'(400 + engine_link), 5'd0, 3'd4, 1'b0, 3'd0, 2'b00, 1'b0, 1'b0};
    wr(link_addr(apb_link, O_CFG), old_apb);
    if (!same) wr(link_addr(engine_link, O_CFG), old_engine);
    else old_engine = old_apb;
    idle(2);

    // values that differ from the old ones and from each other in every field
    data = {4'd0, 12'(200 + apb_link), 5'd0, 3'd6, 1'b0, 3'd5, 2'b00, 1'b0, 1'b1};
    eng_link = 7'(engine_link);
    eng_mask = !strb[0];
    eng_delay = 3'd7;
    eng_offset = 3'd1;
    eng_bofs = 12'(300 + engine_link);
    merged = merge(old_apb, data, strb) & LNK_CFG_FIELDS;
    if (!same) begin
      want_apb = merged;
      want_engine = eng_apply(old_engine);
    end else if (at < 2) begin
      want_apb = merge(eng_apply(old_apb), data, strb) & LNK_CFG_FIELDS;
    end else if (at == 2) begin
      want_apb = merged;
    end else begin
      want_apb = eng_apply(merged);
    end

    fork
      wr(link_addr(apb_link, O_CFG), data, strb);
      begin
        for (int k = 0; k < at; k++) next_cycle();
        eng_wr = 1'b1;
        n_eng_writes++;
        #(CHECK_AT - DRIVE_AT + 100);
        // The monitor has checked this cycle. The ports show the engine write
        // from the next cycle on, and an APB write of the same link that
        // completes next lands its bytes on top of it.
        if (!same) begin
          m_lnk_cfg[engine_link] = want_engine;
          m_lnk_cfg_next[engine_link] = want_engine;
          m_lnk_cfg_port[engine_link] = want_engine;
        end else if (at == 0) begin
          m_lnk_cfg[apb_link] = eng_apply(old_apb);
          m_lnk_cfg_next[apb_link] = eng_apply(old_apb);
          m_lnk_cfg_port[apb_link] = eng_apply(old_apb);
        end else if (at == 1) begin
          m_lnk_cfg[apb_link] = want_apb;
          m_lnk_cfg_next[apb_link] = want_apb;
          m_lnk_cfg_port[apb_link] = eng_apply(old_apb);
        end else if (at == 2) begin
          n_eng_lost++;
        end else begin
          m_lnk_cfg[apb_link] = want_apb;
          m_lnk_cfg_next[apb_link] = want_apb;
          m_lnk_cfg_port[apb_link] = want_apb;
        end
        next_cycle();
        eng_wr = 1'b0;
      end
    join
    idle(2);
    rd_expect(link_addr(apb_link, O_CFG), want_apb);
    if (!same) rd_expect(link_addr(engine_link, O_CFG), want_engine);
  endtask

  task automatic sc_engine_meet();
    int links[3];
    force u_dut.cal_cfg_wr = eng_wr;
    force u_dut.cal_cfg_link = eng_link;
    force u_dut.cal_cfg_en = 4'hF;
    force u_dut.cal_cfg_mask = eng_mask;
    force u_dut.cal_cfg_wr_delay = eng_delay;
    force u_dut.cal_cfg_rd_offset = eng_offset;
    force u_dut.cal_cfg_bcid_ofs = eng_bofs;
    wr(R_BC_LOAD, 32'd0);
    wr(R_TRIG_AGE, 32'd0);
    wr(R_ORBIT_LEN, 32'd3564);
    links = '{1, NL / 2, NL - 1};
    foreach (links[i]) begin
      for (int at = 0; at < 4; at++) begin
        eng_meet(links[i], links[i], 4'hE, at);
        eng_meet(links[i], links[i], 4'h1, at);
        eng_meet(links[i], links[i], 4'hF, at);
      end
      // another link written by the engine in the completing cycle takes its write
      eng_meet(links[i], links[(i+1)%3], 4'hE, 2);
    end
    release u_dut.cal_cfg_wr;
    release u_dut.cal_cfg_link;
    release u_dut.cal_cfg_en;
    release u_dut.cal_cfg_mask;
    release u_dut.cal_cfg_wr_delay;
    release u_dut.cal_cfg_rd_offset;
    release u_dut.cal_cfg_bcid_ofs;
    idle(2);
    $display("engine writes %0d, of them %0d in the completing cycle of an APB write of the same link",
             n_eng_writes, n_eng_lost);
    if (n_eng_lost != 3 * 3) fail("engine writes in the completing cycle not all placed");
  endtask

  task automatic sc_random();
    logic [15:0] addr;
    logic [31:0] data;
    bit unused_err;
    for (int k = 0; k < 4000; k++) begin
      if ($urandom_range(20) == 0) random_status();
      if ($urandom_range(10) == 0) begin
        tim_bcr_phase_err = 1'($urandom);
        tim_bcr_orbit_err = 1'($urandom);
        next_cycle();
        tim_bcr_phase_err = 1'b0;
        tim_bcr_orbit_err = 1'b0;
      end
      hw_phase_in_access = $urandom_range(7) == 0;
      hw_orbit_in_access = $urandom_range(7) == 0;
      xch_in_setup = ($urandom_range(7) == 0) ? 2'($urandom) : 2'd0;
      xch_in_first = ($urandom_range(7) == 0) ? 2'($urandom) : 2'd0;
      xch_in_done  = ($urandom_range(7) == 0) ? 2'($urandom) : 2'd0;
      case ($urandom_range(
          12
      ))
        0, 1, 2: addr = random_link_addr();
        3: addr = ovl_addr($urandom_range(OVL_ENTRIES + 20));
        4: addr = 16'($urandom);
        5:
        addr = ($urandom_range(1) != 0) ? iso_addr($urandom_range(ISO_ENTRIES + 20)) :
            self_addr($urandom_range(SELF_ENTRIES + 4));
        6: addr = R_ISO_PT_MIN;
        7: addr = XCH_OVL_BASE + 16'(4 * $urandom_range(63));
        default: addr = 16'(4 * $urandom_range(31));
      endcase
      data = $urandom;
      // keep the refusal rules busy with values near their limits
      if ($urandom_range(1) != 0) data[11:0] = 12'($urandom_range(40));
      if ($urandom_range(1) != 0) data[27:16] = 12'($urandom_range(40));
      apb_xfer(1'($urandom), addr, data, 4'($urandom), data, unused_err);
      if ($urandom_range(3) == 0) idle($urandom_range(1, 3));
      if ($urandom_range(300) == 0) reset_block($urandom_range(0, 3));
    end
  endtask

  // MAIN
  initial begin
    hw_phase_in_access = 1'b0;
    hw_orbit_in_access = 1'b0;
    // Power-up reset with a falling edge, so that the asynchronous reset
    // clears the registers before the first clock edge.
    #1;
    rst_sys_n = 1'b0;
    repeat (3) @(posedge clk_sys);
    #(RELEASE_AT);
    rst_sys_n = 1'b1;
    #(DRIVE_AT - RELEASE_AT);

    sc_reset_values();
    sc_access_types();
    sc_w1c_collision();
    sc_refusals();
    sc_strobes();
    sc_isolation();
    sc_exchange();
    sc_unmapped();
    sc_fan_out();
    sc_prbs();
    sc_status();
    sc_reset_cases();
    sc_engine_meet();
    xch_random = 1'b1;
    sc_random();
    xch_random = 1'b0;
    idle(4);

    for (int e = 0; e < OVL_ENTRIES; e++)
    if (table_mem[e] !== m_table[e]) fail($sformatf("table entry %0d differs", e));
    for (int e = 0; e < ISO_ENTRIES; e++)
    if (iso_mem[e] !== m_iso[e]) fail($sformatf("isolation entry %0d differs", e));
    for (int e = 0; e < SELF_ENTRIES; e++)
    if (self_mem[e] !== m_self[e]) fail($sformatf("same-link entry %0d differs", e));
    for (int e = 0; e < XCH_OVL_ENTRIES; e++)
    if (xov_mem[e] !== m_xov[e]) fail($sformatf("cross-chip overlap entry %0d differs", e));
    for (int e = 0; e < XCH_ISO_ENTRIES; e++)
    if (xiso_mem[e] !== m_xiso[e]) fail($sformatf("cross-chip isolation entry %0d differs", e));
    $display("cycles %0d, links %0d, table entries %0d", cyc, NL, OVL_ENTRIES);
    $display("reads %0d, writes %0d, refused %0d, table reads %0d, table writes %0d, sticky collisions %0d",
             n_reads, n_writes, n_refused, n_table_reads, n_table_writes, n_sticky_collisions);
    $display("isolation table reads %0d, writes %0d, ISO_PT_MIN writes %0d", n_iso_reads,
             n_iso_writes, n_pt_min_writes);
    $display("cross-chip table reads %0d, writes %0d, XCH_CNT reads %0d, saturated counts %0d",
             n_xch_reads, n_xch_writes, n_xch_cnt_reads, n_xch_saturated);
    $display("bad crossings meeting a count clear in its setup cycle %0d, first access cycle %0d, completing cycle %0d, a flag W1C %0d",
             n_xch_setup_meets, n_xch_first_meets, n_xch_done_meets, n_xch_sticky_meets);
    if (errors != 0) fail($sformatf("%0d mismatches", errors));
    if (n_refused == 0 || n_table_reads == 0 || n_table_writes == 0 || n_sticky_collisions == 0 ||
        n_iso_reads == 0 || n_iso_writes == 0 || n_pt_min_writes == 0 || n_xch_reads == 0 ||
        n_xch_writes == 0 || n_xch_cnt_reads == 0 || n_xch_saturated == 0 ||
        n_xch_setup_meets == 0 || n_xch_first_meets == 0 || n_xch_done_meets == 0 ||
        n_xch_sticky_meets == 0)
      fail("a counted event never happened");
    $display("PASS: smp_regs");
    $finish;
  end

endmodule
