`timescale 1ps / 1fs
`include "smp_tb_names.svh"
/* verilator lint_off BLKSEQ */
// Top-level testbench of Sailor-MTP.
module `SMP_TB_TOP #(
    parameter int NUM_BARREL = 8,
    parameter int NUM_ENDCAP = 16,
    parameter int CHIP = -1  // position in the ring testbench, -1 for a chip alone
) (
    // exchange ports of a chip in the ring testbench, unused alone
    output logic [62:0] ring_xl_tx,
    output logic [62:0] ring_xu_tx,
    input  logic [62:0] ring_xl_rx,
    input  logic [62:0] ring_xu_rx
);
  import `SMP_TB_PKG::*;
  import `SMP_TB_ENV_PKG::*;

  localparam int NL = NUM_BARREL + NUM_ENDCAP;
  localparam longint TX_START = (NUM_BARREL == 32 && NUM_ENDCAP == 72) ? 22 : 18;

  // DUT PORTS
  logic clk_sys;
  wire [NL-1:0] lnk_clk;
  wire [NL-1:0] lnk_rst_n;
  wire [16*NL-1:0] lnk_data;
  wire [2*NL-1:0] lnk_charisk;
  wire [2*NL-1:0] lnk_code_err;
  wire [2*NL-1:0] lnk_disp_err;
  logic ttc_bcr;
  logic ttc_ecr;
  logic ttc_l1a;
  logic [63:0] tx0_data;
  logic tx0_sof;
  logic [63:0] tx1_data;
  logic tx1_sof;
  logic [63:0] ro_tdata;
  logic ro_tvalid;
  logic ro_tready;
  logic ro_tlast;
  logic busy;
  logic [62:0] xl_tx_data;
  logic [62:0] xu_tx_data;
  logic [62:0] xl_rx_data;
  logic [62:0] xu_rx_data;

  smp_tb_if u_if (.clk_sys(clk_sys));

  smp_top #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP)
  ) u_dut (
      .clk_sys     (clk_sys),
      .rst_sys_n   (u_if.rst_sys_n),
      .lnk_clk     (lnk_clk),
      .lnk_rst_n   (lnk_rst_n),
      .lnk_data    (lnk_data),
      .lnk_charisk (lnk_charisk),
      .lnk_code_err(lnk_code_err),
      .lnk_disp_err(lnk_disp_err),
      .ttc_bcr     (ttc_bcr),
      .ttc_ecr     (ttc_ecr),
      .ttc_l1a     (ttc_l1a),
      .apb_paddr   (u_if.apb_paddr),
      .apb_psel    (u_if.apb_psel),
      .apb_penable (u_if.apb_penable),
      .apb_pwrite  (u_if.apb_pwrite),
      .apb_pwdata  (u_if.apb_pwdata),
      .apb_pstrb   (u_if.apb_pstrb),
      .apb_pprot   (u_if.apb_pprot),
      .apb_prdata  (u_if.apb_prdata),
      .apb_pready  (u_if.apb_pready),
      .apb_pslverr (u_if.apb_pslverr),
      .irq         (u_if.irq),
      .tx0_data    (tx0_data),
      .tx0_sof     (tx0_sof),
      .tx1_data    (tx1_data),
      .tx1_sof     (tx1_sof),
      .xl_tx_data  (xl_tx_data),
      .xu_tx_data  (xu_tx_data),
      .xl_rx_data  (xl_rx_data),
      .xu_rx_data  (xu_rx_data),
      .ro_tdata    (ro_tdata),
      .ro_tvalid   (ro_tvalid),
      .ro_tready   (ro_tready),
      .ro_tlast    (ro_tlast),
      .busy        (busy)
  );

  // LINK MODELS
  for (genvar l = 0; l < NL; l++) begin : g_link
    `SMP_TB_LINK #(
        .LINK  (l),
        .ENDCAP(l >= NUM_BARREL)
    ) u_link (
        .lnk_clk     (lnk_clk[l]),
        .lnk_rst_n   (lnk_rst_n[l]),
        .lnk_data    (lnk_data[16*l+:16]),
        .lnk_charisk (lnk_charisk[2*l+:2]),
        .lnk_code_err(lnk_code_err[2*l+:2]),
        .lnk_disp_err(lnk_disp_err[2*l+:2])
    );
  end

  // TX MONITOR
  `SMP_TB_TXMON u_txmon (
      .clk_sys   (clk_sys),
      .rst_sys_n (u_if.rst_sys_n),
      .tx0_data  (tx0_data),
      .tx0_sof   (tx0_sof),
      .tx1_data  (tx1_data),
      .tx1_sof   (tx1_sof),
      .ro_tdata  (ro_tdata),
      .ro_tvalid (ro_tvalid),
      .ro_tlast  (ro_tlast),
      .busy      (busy),
      .irq       (u_if.irq),
      .apb_pready(u_if.apb_pready)
  );

  // EXCHANGE PORTS
  // Alone, the inputs take what a test drives on the interface, zero unless a neighbour model
  // runs. In the ring the board drives them.
  assign xl_rx_data = (CHIP < 0) ? u_if.xl_rx_data : ring_xl_rx;
  assign xu_rx_data = (CHIP < 0) ? u_if.xu_rx_data : ring_xu_rx;
  assign ring_xl_tx = xl_tx_data;
  assign ring_xu_tx = xu_tx_data;

  function automatic void log_port(string kind, int port_end, logic [62:0] value);
    log_line($sformatf("%s %0d %0d %016h", kind, now_fs(), port_end, value));
  endfunction

  always @(xl_tx_data) log_port("xtx", 0, xl_tx_data);
  always @(xu_tx_data) log_port("xtx", 1, xu_tx_data);
  always @(xl_rx_data) log_port("xrx", 0, xl_rx_data);
  always @(xu_rx_data) log_port("xrx", 1, xu_rx_data);

  // BOUND CHECKERS
  // Every instance of a unit gets its checker, in both builds. Verilator stops
  // at the first failed assertion, so the run ends without SIM-PASS and the
  // model reports the test as failed. A gate-level run has no units to bind
  // to and keeps only the checkers on the ports of the top. A bind reaches every instance of
  // its unit, so the second chip of the ring testbench takes the binds of the first.
`ifndef SMP_TB_PEER
`ifndef SMP_GLS
  bind smp_timing smp_timing_chk #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP)
  ) u_timing_chk (.*);

  // The synchronized system reset of a link starts from a random value and
  // is cleared only at the first link clock edge. The checker is held off
  // by rst_sys_n as well, so that edge does not check the random start.
  bind smp_link_rx smp_link_rx_chk #(
      .NUM_CAND(NUM_CAND)
  ) u_link_rx_chk (
      .*,
      .xing_rst_n(xing_rst_n && rst_sys_n)
  );

  // The slot is read up to the last slice of the build, which the checker
  // takes from the top it sits in.
  bind smp_sync_buf smp_sync_buf_chk #(
      .NUM_CAND(NUM_CAND)
  ) u_sync_buf_chk (
      .*,
      .slot_read_last(smp_top.SMP_SLICE_START + 3)
  );

  bind smp_sort smp_sort_chk #(
      .KPS        (KPS),
      .NOUT       (NOUT),
      .REC_W      (REC_W),
      .KEY_W      (KEY_W),
      .TOP_CYCLE  (TOP_CYCLE),
      .SLICE_START(SLICE_START)
  ) u_sort_chk (.*);

  bind smp_out_fmt smp_out_fmt_chk #(
      .TX_START(SMP_TX_START),
      .NL      (SMP_NL),
      .NCAND   (SMP_NCAND)
  ) u_out_fmt_chk (.*);

  bind smp_xchg smp_xchg_chk u_xchg_chk (.*);

  bind smp_rate smp_rate_chk #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP),
      .KPS       (SMP_KPS),
      .REC_W     (SMP_REC_W),
      .WORDS     (WORDS),
      .WORD_W    (WORD_W),
      .CNT_W     (CNT_W)
  ) u_rate_chk (.*);
`endif

  // The APB checker watches the ports of the top. The register file leaves
  // reset two edges after rst_sys_n rises, and the checker counts them.
  bind smp_top smp_apb_chk #(
      .RELEASE_EDGES(2)
  ) u_apb_chk (.*);
  bind smp_top smp_axis_chk u_axis_chk (.*);

  // CALIBRATION AND LEVEL-1 CHECKERS
  // smp_calib_chk carries its own bind to smp_calib.
`ifndef SMP_GLS
  bind smp_l1 smp_l1_chk #(.NUM_LINKS(NUM_BARREL + NUM_ENDCAP)) u_l1_chk (.*);
  bind smp_spy smp_spy_chk #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP)
  ) u_spy_chk (.*);
`endif
`endif

  // READOUT MONITOR
  `SMP_TB_ROMON #(
      .CHIP(CHIP)
  ) u_romon (
      .clk_sys  (clk_sys),
      .rst_sys_n(u_if.rst_sys_n),
      .ttc_l1a  (ttc_l1a),
      .ttc_ecr  (ttc_ecr),
      .ro_tdata (ro_tdata),
      .ro_tvalid(ro_tvalid),
      .ro_tready(ro_tready),
      .ro_tlast (ro_tlast),
      .busy     (busy)
  );

  // SYSTEM CLOCK AND WATCHDOG
  longint watchdog_edges = 2_000_000;

  task automatic wait_until_fs(longint t_fs);
    longint now;
    now = now_fs();
    /* verilator lint_off ZERODLY */
    if (t_fs > now) #((t_fs - now) / 1000.0);
    /* verilator lint_on ZERODLY */
  endtask

  initial begin
    clk_sys = 1'b0;
    sys_edge = 0;
    forever begin
      wait_until_fs(sys_edge_fs(sys_edge + 1));
      sys_edge++;
      clk_sys = 1'b1;
      if (sys_edge > watchdog_edges) begin
        $display("SIM-FAIL: %s watchdog at cycle %0d", test_name, sys_edge);
        finish_files();
        $finish;
      end
      wait_until_fs(((2 * sys_edge + 1) * 2 * XING_FS + 2 * CYC) / (4 * CYC));
      clk_sys = 1'b0;
    end
  end

  // TTC
  bit ttc_l1a_enable = 1'b1;

  initial begin
    ttc_last_bcr = -1;
    ttc_force_bcr = -1;
    timing_start = -1;
    ttc_bcr = 1'b0;
    ttc_ecr = 1'b0;
    ttc_l1a = 1'b0;
    ro_tready = 1'b1;
  end

  always @(posedge clk_sys) begin
    bit bcr;
    longint grid;
    grid = sys_edge - longint'(ttc_shift);
    bcr = ttc_enable && ttc_bcr_enable && grid > 0 && (grid % CYC == 10 - longint'(ttc_phase)) &&
        ((grid / CYC) % longint'(orbit_len) == longint'(orbit_len) - 1);
    bcr = bcr || sys_edge == ttc_force_bcr;
    ttc_bcr <= bcr;
    if (bcr) begin
      log_line($sformatf("bcr %0d %0d", now_fs(), sys_edge));
      if (u_if.rst_sys_n) begin
        ttc_last_bcr = sys_edge;
        if (timing_start < 0) begin
          timing_start = sys_edge;
          tx_timing_run = 1'b1;
        end
      end
    end
  end

  // TEST CONTROL
  string log_dir = "build/verif/run";
  smp_tb_env env;

  // PIPELINE MACRO UPSETS
  // Bits queued by a test are flipped in the macro model at the falling edge, clear of the
  // macro's own clock edge.
`ifndef SMP_GLS
  localparam int PIPE_COLS = (NUM_BARREL == 32 && NUM_ENDCAP == 72) ? 2 : 1;

  for (genvar c = 0; c < PIPE_COLS; c++) begin : g_upset
    always @(negedge clk_sys) begin
      logic [7:0] addr;
      logic [7:0] bit_pos;
      if (env != null) begin
        while (env.upset_take(c, addr, bit_pos)) begin
          u_dut.u_l1.u_rec.u_pipe_ram.g_macro.g_col[c].g_256.u_macro.mem[addr][bit_pos] =
              ~u_dut.u_l1.u_rec.u_pipe_ram.g_macro.g_col[c].g_256.u_macro.mem[addr][bit_pos];
        end
      end
    end
  end
`endif

  // LEVEL-1 TRIGGER AND READOUT READY
  always @(negedge clk_sys) begin
    ttc_l1a <= ttc_enable && ttc_l1a_enable && env != null &&
        env.l1a_next(sys_edge, ro_tvalid && ro_tready && ro_tlast);
    ttc_ecr <= ttc_enable && env != null && env.ecr_next(sys_edge);
  end

  always @(posedge clk_sys) ro_tready <= env == null || env.ready_next(sys_edge);

  function automatic void finish_files();
    log_line($sformatf("end %0d %0d", now_fs(), sys_edge));
    $fclose(log_fd);
    $fclose(tx_fd);
    log_fd = 0;
    tx_fd  = 0;
  endfunction

  // In the ring the first chip ends the run once both have finished.
  task automatic finish_test();
    int errors;
    finish_files();
    errors = tb_errors;
    if (CHIP >= 0) begin
      smp_tb_ring_pkg::chip_errors[CHIP] = tb_errors;
      smp_tb_ring_pkg::chip_done[CHIP] = 1'b1;
      if (CHIP != 0) return;
      while (!smp_tb_ring_pkg::chip_done[1]) @(posedge clk_sys);
      errors = smp_tb_ring_pkg::chip_errors[0] + smp_tb_ring_pkg::chip_errors[1];
    end
    if (errors == 0) $display("SIM-PASS: %s", test_name);
    else $display("SIM-FAIL: %s %0d testbench error(s)", test_name, errors);
    $finish;
  endtask

  initial begin
    longint seed_arg;
    string name;
    if ($value$plusargs("seed=%d", seed_arg)) seed = seed_arg;
    if (!$value$plusargs("test=%s", name)) name = "e2e";
    void'($value$plusargs("logdir=%s", log_dir));
    void'($value$plusargs("watchdog=%d", watchdog_edges));
    ring_chip = CHIP;
    if (CHIP >= 0) begin
      smp_tb_ring_pkg::ring_seed = seed;
      seed = longint'(mix64(64'(seed) + 64'(CHIP)));
      log_dir = $sformatf("%s/chip%0d", log_dir, CHIP);
    end
    test_name = name;
    num_barrel = NUM_BARREL;
    num_endcap = NUM_ENDCAP;
    nl = NL;
    tx_start = TX_START;
    log_fd = $fopen({log_dir, "/stim.log"}, "w");
    tx_fd = $fopen({log_dir, "/tx.log"}, "w");
    if (log_fd == 0 || tx_fd == 0) begin
      $display("SIM-FAIL: %s cannot open logs in %s", test_name, log_dir);
      $finish;
    end
    log_line($sformatf("cfg 0 num_barrel %0d", NUM_BARREL));
    log_line($sformatf("cfg 0 num_endcap %0d", NUM_ENDCAP));
    log_line($sformatf("cfg 0 seed %0d", seed));
    log_line($sformatf("cfg 0 test %s", test_name));
    if (CHIP >= 0) log_line($sformatf("cfg 0 chip %0d", CHIP));
    log_port("xtx", 0, xl_tx_data);
    log_port("xtx", 1, xu_tx_data);
    log_port("xrx", 0, xl_rx_data);
    log_port("xrx", 1, xu_rx_data);
    u_if.xl_rx_data = '0;
    u_if.xu_rx_data = '0;
    u_if.rst_sys_n = 1'b1;
    u_if.apb_psel = 1'b0;
    u_if.apb_penable = 1'b0;
    u_if.apb_pwrite = 1'b0;
    u_if.apb_paddr = '0;
    u_if.apb_pwdata = '0;
    u_if.apb_pstrb = '0;
    u_if.apb_pprot = '0;
    for (int l = 0; l < NL; l++) lk_hold_reset[l] = 1'b1;

    // resets are asserted by an edge, so the asynchronous reset of every flop is exercised
    #100;
    u_if.rst_sys_n = 1'b0;
    log_line($sformatf("rsys %0d 0 0", now_fs()));
    env = new(u_if);
    env.run_test(name);
    finish_test();
  end

endmodule
