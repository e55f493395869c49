`timescale 1ps / 1fs
// Reset from unknown state: every control output known after rst_sys_n, small build.
module tb_smp_gls;

  localparam integer NUM_BARREL = 8;
  localparam integer NUM_ENDCAP = 16;
  localparam integer NL = NUM_BARREL + NUM_ENDCAP;
  localparam integer OVL_ENTRIES = 2 * (NUM_BARREL + 2 * NUM_ENDCAP);
  localparam integer XCH_ENTRIES = 16;  // two ends, four edge boundaries, two entries
  localparam integer CYC = 11;  // system cycles per crossing
  localparam integer ORBIT = 40;
  localparam integer RUN_XINGS = 330;  // crossings checked after the first BCR
  localparam integer SEND_XING = 20;  // links idle before this crossing
  localparam integer L1A_XING = 150;  // FILLED is set at crossing 130
  localparam integer ERROR_PRINT_MAX = 40;

  `include "smp_regmap.vh"

  // DUT PORTS
  reg clk_sys;
  reg rst_sys_n;
  wire [NL-1:0] lnk_clk;
  reg [NL-1:0] lnk_rst_n;
  wire [16*NL-1:0] lnk_data;
  wire [2*NL-1:0] lnk_charisk;
  reg ttc_bcr;
  reg ttc_ecr;
  reg ttc_l1a;
  reg [15:0] apb_paddr;
  reg apb_psel;
  reg apb_penable;
  reg apb_pwrite;
  reg [31:0] apb_pwdata;
  reg [3:0] apb_pstrb;
  reg [2:0] apb_pprot;
  wire [31:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  wire irq;
  wire [63:0] tx0_data;
  wire tx0_sof;
  wire [63:0] tx1_data;
  wire tx1_sof;
  wire [63:0] ro_tdata;
  wire ro_tvalid;
  reg ro_tready;
  wire ro_tlast;
  wire busy;
  wire [62:0] xl_tx_data;
  wire [62:0] xu_tx_data;
  reg [62:0] xl_board_r;  // upper end to lower end
  reg [62:0] xu_board_r;  // lower end to upper end

  smp_top #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP)
  ) u_dut (
      .clk_sys     (clk_sys),
      .rst_sys_n   (rst_sys_n),
      .lnk_clk     (lnk_clk),
      .lnk_rst_n   (lnk_rst_n),
      .lnk_data    (lnk_data),
      .lnk_charisk (lnk_charisk),
      .lnk_code_err({2 * NL{1'b0}}),
      .lnk_disp_err({2 * NL{1'b0}}),
      .ttc_bcr     (ttc_bcr),
      .ttc_ecr     (ttc_ecr),
      .ttc_l1a     (ttc_l1a),
      .apb_paddr   (apb_paddr),
      .apb_psel    (apb_psel),
      .apb_penable (apb_penable),
      .apb_pwrite  (apb_pwrite),
      .apb_pwdata  (apb_pwdata),
      .apb_pstrb   (apb_pstrb),
      .apb_pprot   (apb_pprot),
      .apb_prdata  (apb_prdata),
      .apb_pready  (apb_pready),
      .apb_pslverr (apb_pslverr),
      .irq         (irq),
      .tx0_data    (tx0_data),
      .tx0_sof     (tx0_sof),
      .tx1_data    (tx1_data),
      .tx1_sof     (tx1_sof),
      .ro_tdata    (ro_tdata),
      .ro_tvalid   (ro_tvalid),
      .ro_tready   (ro_tready),
      .ro_tlast    (ro_tlast),
      .busy        (busy),
      .xl_tx_data  (xl_tx_data),
      .xu_tx_data  (xu_tx_data),
      .xl_rx_data  (xl_board_r),
      .xu_rx_data  (xu_board_r)
  );

  // EXCHANGE BOARD
  // The chip's upper end faces its own lower end, a ring of one chip. One
  // register per direction keeps the word inside the two-period board budget
  // from launch to capture. The registers start unknown.
  always @(posedge clk_sys) begin
    xl_board_r <= xu_tx_data;
    xu_board_r <= xl_tx_data;
  end

  // LINKS
  // Phases are spread over one word so that the links arm at different
  // window positions.
  reg link_send;

  genvar l;
  generate
    for (l = 0; l < NL; l = l + 1) begin : g_link
      smp_gls_link #(
          .LINK    (l),
          .ENDCAP  (l >= NUM_BARREL),
          .PHASE_PS(400 + 113 * l),
          .ORBIT   (ORBIT)
      ) u_link (
          .send       (link_send),
          .lnk_clk    (lnk_clk[l]),
          .lnk_data   (lnk_data[16*l+:16]),
          .lnk_charisk(lnk_charisk[2*l+:2])
      );
    end
  endgenerate

  // SYSTEM CLOCK
  // Eleven cycles per 25 ns crossing, 2272.727 ps each.
  initial begin
    clk_sys = 1'b0;
    forever begin
      #(25000.0 / 22.0);
      clk_sys = ~clk_sys;
    end
  end

  // CYCLE COUNT AND TTC
  integer cycle = -1;  // system cycles since the rst_sys_n release
  integer bcr_cycle = -1;  // cycle of the first BCR
  integer xing = -1;  // crossings since the first BCR
  reg ttc_run;
  reg l1a_run;
  reg [31:0] rng;

  initial begin
    ttc_run = 1'b0;
    l1a_run = 1'b0;
    rng = 32'h1234_5678;
  end

  function [31:0] next_rng;
    input [31:0] value;
    reg [31:0] x;
    begin
      x = value ^ (value << 13);
      x = x ^ (x >> 17);
      next_rng = x ^ (x << 5);
    end
  endfunction

  always @(posedge clk_sys) begin
    if (cycle >= 0) cycle <= cycle + 1;
    if (bcr_cycle >= 0) xing <= (cycle + 1 - bcr_cycle) / CYC;
    rng <= next_rng(rng);
    if (cycle > 0 && cycle % (50 * CYC) == 0) begin
      $display("run: cycle %0d, crossing %0d", cycle, xing);
      $fflush;
    end
    ttc_bcr <= 1'b0;
    ttc_ecr <= 1'b0;
    ttc_l1a <= 1'b0;
    if (ttc_run) begin
      if (bcr_cycle < 0) begin
        bcr_cycle <= cycle + 1;
        ttc_bcr   <= 1'b1;
      end else if ((cycle + 1 - bcr_cycle) % (ORBIT * CYC) == 0) begin
        ttc_bcr <= 1'b1;
      end
      if (l1a_run) begin
        ttc_l1a <= (rng[7:0] < 8'd6);
        ttc_ecr <= (rng[15:8] == 8'd0);
      end
    end
    ro_tready <= l1a_run ? rng[20] | rng[21] : 1'b1;
  end

  // X CHECKS
  // Outputs are sampled at the falling edge, every cycle after the release.
  integer x_errors = 0;
  integer tx_frames = 0;
  integer tx_filled = 0;  // frames with candidates
  integer tx_xch_used = 0;  // frames with the words of both ends used
  integer tx_word = 11;
  integer ro_beats = 0;
  integer ro_events = 0;

  task report_x;
    input [8*12-1:0] name;
    begin
      x_errors = x_errors + 1;
      if (x_errors <= ERROR_PRINT_MAX)
        $display("ERROR: %0s unknown at cycle %0d (crossing %0d)", name, cycle, xing);
    end
  endtask

  always @(negedge clk_sys) begin
    if (cycle >= 0) begin
      if (tx0_sof === 1'bx || tx0_sof === 1'bz) report_x("tx0_sof");
      if (tx1_sof === 1'bx || tx1_sof === 1'bz) report_x("tx1_sof");
      if (ro_tvalid === 1'bx || ro_tvalid === 1'bz) report_x("ro_tvalid");
      if (ro_tlast === 1'bx || ro_tlast === 1'bz) report_x("ro_tlast");
      if (busy === 1'bx || busy === 1'bz) report_x("busy");
      if (irq === 1'bx || irq === 1'bz) report_x("irq");
      if (apb_pready === 1'bx || apb_pready === 1'bz) report_x("apb_pready");
      if (apb_pslverr === 1'bx || apb_pslverr === 1'bz) report_x("apb_pslverr");
      if ((^xl_tx_data) === 1'bx) report_x("xl_tx_data");
      if ((^xu_tx_data) === 1'bx) report_x("xu_tx_data");

      // frame words from each start flag
      if (tx0_sof === 1'b1) begin
        tx_word   = 0;
        tx_frames = tx_frames + 1;
      end
      if (tx_word < 11) begin
        if (^tx0_data === 1'bx) report_x("tx0_data");
        if (^tx1_data === 1'bx) report_x("tx1_data");
        if (tx_word == 8 && tx0_data[16:12] !== 5'd0) tx_filled = tx_filled + 1;
        if (tx_word == 0 && tx1_data[46:45] === 2'b11) tx_xch_used = tx_xch_used + 1;
        tx_word = tx_word + 1;
      end

      if (ro_tvalid === 1'b1 && ^ro_tdata === 1'bx) report_x("ro_tdata");
      if (ro_tvalid === 1'b1 && ro_tready === 1'b1) begin
        ro_beats = ro_beats + 1;
        if (ro_tlast === 1'b1) ro_events = ro_events + 1;
      end
    end
  end

  // APB MASTER
  integer apb_reads = 0;
  integer tb_errors = 0;

  task apb_xfer;
    input write;
    input [15:0] addr;
    input [31:0] wdata;
    output [31:0] rdata;
    integer waited;
    begin
      @(posedge clk_sys);
      apb_psel <= 1'b1;
      apb_penable <= 1'b0;
      apb_pwrite <= write;
      apb_paddr <= addr;
      apb_pwdata <= wdata;
      apb_pstrb <= write ? 4'hF : 4'h0;
      @(posedge clk_sys);
      apb_penable <= 1'b1;
      waited = 0;
      @(negedge clk_sys);
      while (apb_pready !== 1'b1 && waited < 64) begin
        waited = waited + 1;
        @(negedge clk_sys);
      end
      if (waited >= 64) begin
        tb_errors = tb_errors + 1;
        $display("ERROR: APB transfer to %04h never completed", addr);
      end
      rdata = apb_prdata;
      if (!write) begin
        apb_reads = apb_reads + 1;
        if (^rdata === 1'bx) begin
          x_errors = x_errors + 1;
          if (x_errors <= ERROR_PRINT_MAX)
            $display(
                "ERROR: apb_prdata %08h unknown reading %04h at cycle %0d", rdata, addr, cycle
            );
        end
      end
      @(posedge clk_sys);
      apb_psel <= 1'b0;
      apb_penable <= 1'b0;
    end
  endtask

  task reg_write;
    input [15:0] addr;
    input [31:0] data;
    reg [31:0] unused;
    begin
      apb_xfer(1'b1, addr, data, unused);
    end
  endtask

  task reg_read;
    input [15:0] addr;
    output [31:0] data;
    begin
      apb_xfer(1'b0, addr, 32'h0, data);
    end
  endtask

  // Every register of the map, unused global words included.
  task read_all;
    integer a;
    integer k;
    reg [31:0] data;
    begin
      for (a = 0; a <= SMP_REG_XCH_CNT; a = a + 4) reg_read(a, data);
      for (k = 0; k < NL; k = k + 1)
      for (a = 0; a < 16'h18; a = a + 4) reg_read(SMP_LINK_BASE + SMP_LINK_STRIDE * k + a, data);
      for (a = SMP_CAL_CFG; a <= SMP_CAL_AGES; a = a + 4) reg_read(a, data);
      for (k = 0; k < NL; k = k + 1) reg_read(SMP_CAL_RESULT + 4 * k, data);
      for (a = SMP_L1_CFG; a <= SMP_L1_STICKY; a = a + 4) reg_read(a, data);
      for (k = 0; k < OVL_ENTRIES; k = k + 1) reg_read(SMP_OVL_BASE + 4 * k, data);
      for (k = 0; k < XCH_ENTRIES; k = k + 1) begin
        reg_read(SMP_XCH_OVL_BASE + 4 * k, data);
        reg_read(SMP_XCH_ISO_BASE + 4 * k, data);
      end
    end
  endtask

  // SEQUENCE
  integer k;
  integer locked;
  integer up;
  integer age;
  reg [31:0] data;

  initial begin
    rst_sys_n = 1'b1;
    lnk_rst_n = {NL{1'b1}};
    link_send = 1'b0;
    ttc_bcr = 1'b0;
    ttc_ecr = 1'b0;
    ttc_l1a = 1'b0;
    ro_tready = 1'b1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = 16'h0;
    apb_pwdata = 32'h0;
    apb_pstrb = 4'h0;
    apb_pprot = 3'h0;

    // resets asserted by an edge, link resets released first
    repeat (20) @(posedge clk_sys);
    #100;
    rst_sys_n = 1'b0;
    lnk_rst_n = {NL{1'b0}};
    repeat (10) @(posedge clk_sys);
    for (k = 0; k < NL; k = k + 1) begin
      #(97 * k);
      lnk_rst_n[k] = 1'b1;
    end
    repeat (4) @(posedge clk_sys);
    @(negedge clk_sys);
    rst_sys_n = 1'b1;
    cycle = 0;

    // stopped timing unit, idle links
    reg_read(SMP_REG_ID, data);
    if (data !== 32'h534D_0102) begin  // release 1.2, from the register table
      tb_errors = tb_errors + 1;
      $display("ERROR: ID reads %08h", data);
    end
    read_all;
    reg_write(SMP_REG_ORBIT_LEN, ORBIT);
    ttc_run = 1'b1;
    wait (xing >= SEND_XING);
    link_send = 1'b1;

    // links lock and realign by themselves, then the ages are taken from the BCID latch
    wait (xing >= SEND_XING + 3 * ORBIT);
    reg_read(SMP_LINK_BASE + SMP_LNK_BCID, data);
    age = (ORBIT - data[11:0]) % ORBIT;
    reg_write(SMP_REG_TRIG_AGE, age);
    for (k = 0; k < NL; k = k + 1) begin
      reg_read(SMP_LINK_BASE + SMP_LINK_STRIDE * k + SMP_LNK_BCID, data);
      reg_write(SMP_LINK_BASE + SMP_LINK_STRIDE * k + SMP_LNK_CFG,
                SMP_LNK_CFG_RESET | (((ORBIT - data[11:0]) % ORBIT) << SMP_LNK_CFG_BCID_OFS_LSB));
    end
    // both ends exchange over the board, every cross-chip entry enabled
    for (k = 0; k < XCH_ENTRIES; k = k + 1) begin
      reg_write(SMP_XCH_OVL_BASE + 4 * k, (32'd1 << SMP_XCH_EN) | (k * 37 % 256));
      reg_write(SMP_XCH_ISO_BASE + 4 * k, (32'd1 << SMP_XCH_EN) | (k * 53 % 256));
    end
    reg_write(SMP_REG_ISO_PT_MIN, 32'd4);
    reg_write(SMP_REG_XCH_CFG, 32'd3);
    wait (xing >= L1A_XING);
    l1a_run = 1'b1;
    wait (xing >= RUN_XINGS - 110);
    l1a_run = 1'b0;
    read_all;

    // link state at the end
    locked = 0;
    up = 0;
    for (k = 0; k < NL; k = k + 1) begin
      reg_read(SMP_LINK_BASE + SMP_LINK_STRIDE * k + SMP_LNK_STATUS, data);
      locked = locked + data[SMP_LNK_ST_LOCK];
      up = up + (data[SMP_LNK_ST_UP] & data[SMP_LNK_ST_ADMITTED]);
    end
    if (locked != NL) begin
      tb_errors = tb_errors + 1;
      $display("ERROR: %0d of %0d links locked", locked, NL);
    end
    if (up == 0) begin
      tb_errors = tb_errors + 1;
      $display("ERROR: no link up and admitted");
    end
    wait (xing >= RUN_XINGS);

    $display(
        "gls: %0d cycles, %0d crossings after the first BCR, %0d TX frames (%0d with candidates), %0d readout events",
        cycle, xing, tx_frames, tx_filled, ro_events);
    $display("gls: %0d register reads, %0d links locked, %0d up and admitted (TRIG_AGE %0d)",
             apb_reads, locked, up, age);
    $display("gls: %0d TX frames with the exchange words of both ends used", tx_xch_used);
    if (tx_frames < RUN_XINGS - 5 || tx_filled == 0 || ro_events == 0 || tx_xch_used == 0) begin
      tb_errors = tb_errors + 1;
      $display("ERROR: too few TX frames or readout events");
    end
    if (x_errors == 0 && tb_errors == 0) $display("SIM-PASS: no unknown output");
    else
      $display("SIM-FAIL: %0d unknown output sample(s), %0d other error(s)", x_errors, tb_errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    #(1000.0 * 25000.0);
    $display("SIM-FAIL: watchdog at cycle %0d", cycle);
    $finish;
  end

endmodule
