// Link path testbench: frame lock, error bit, event counters, snapshot and clear, resets, sticky flags and PRBS test.
`timescale 1ps / 1fs
// Times are 64-bit and mix freely with narrower fields.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
// Waits are computed from femtosecond times, and the watchdog count starts
// from its declared value.
/* verilator lint_off ZERODLY */
/* verilator lint_off PROCASSINIT */
// Not every caller of the observation tasks uses all of their results.
/* verilator lint_off UNUSEDSIGNAL */
module tb_smp_link;
  import tb_link_pkg::*;

  localparam int NLINK = 2;  // link 0 barrel, link 1 endcap
  localparam longint WATCHDOG_CYCLES = 64'd2_000_000;
  localparam int ORBIT = 64;
  localparam int STK_CRC = 0;
  localparam int STK_BCID = 1;
  localparam int STK_RX = 2;
  localparam int STK_DOWN = 3;
  localparam int ST_RESET = 0;
  localparam int ST_LOCK = 1;
  localparam int ST_RUN = 2;
  localparam int ST_ALIGN_BUSY = 4;
  localparam int ST_ALIVE = 5;
  localparam int ST_UP = 7;
  localparam int ST_SNAP_PEND = 8;
  localparam int PRBS_ST_LOCK = 0;  // lnk_prbs_status
  localparam int PRBS_ST_UNLOCKED = 1;

  // CLOCKS, RESETS AND CONFIGURATION
  // Resets start released and are asserted at 1 ps, so that every
  // asynchronous reset sees an edge from its random initial state.
  logic rst_sys_n = 1'b1;
  logic [NLINK-1:0] lnk_rst_n = '1;
  logic [NLINK-1:0] sw_align_req = '0;
  logic [2:0] cfg_wr_delay[NLINK];
  logic [2:0] cfg_rd_offset[NLINK];
  logic [11:0] cfg_bcid_ofs[NLINK];
  logic [11:0] cfg_orbit_len = 12'(ORBIT);
  logic [3:0] cfg_lock_loss = 4'd4;
  logic [NLINK-1:0] cfg_auto = '0;
  logic [NLINK-1:0] reg_snap_req = '0;
  logic [NLINK-1:0] reg_cnt_clr = '0;
  logic [3:0] reg_sticky_clr[NLINK];
  logic [NLINK-1:0] cfg_prbs = '0;
  logic [NLINK-1:0] cfg_prbs15 = '0;
  logic [NLINK-1:0] reg_prbs_clr = '0;

  wire clk_sys;
  wire tim_run;
  wire [3:0] tim_phase;
  wire tim_strobe;
  wire tim_last;
  wire [11:0] tim_bc;
  wire tim_bcr_xing;
  wire tim_tick;
  wire tim_status_valid;
  wire [NLINK-1:0] tim_align_pulse;
  wire [NLINK-1:0] tim_align_start;
  wire [NLINK-1:0] tim_align_pend;
  wire [NLINK-1:0] lnk_align_req;

  wire [NLINK-1:0] lnk_clk;
  wire [15:0] lnk_data[NLINK];
  wire [1:0] lnk_charisk[NLINK];
  wire [1:0] lnk_code_err[NLINK];
  wire [1:0] lnk_disp_err[NLINK];

  wire [31:0] rd_cand_b;
  wire [63:0] rd_cand_e;
  wire [NLINK-1:0] lnk_frame_good;
  wire [NLINK-1:0] lnk_frame_pass;  // check of cycle 0, before the frame_good register
  wire [NLINK-1:0] lnk_up;
  wire [8:0] lnk_status[NLINK];
  wire [3:0] lnk_sticky[NLINK];
  wire [2:0] lnk_err_evt[NLINK];  // for the calibration engine
  wire [15:0] lnk_count[NLINK];
  wire [13:0] lnk_bcid[NLINK];
  wire [1:0] lnk_prbs_status[NLINK];

  // MODELS
  tb_timing #(
      .NLINK(NLINK)
  ) u_tim (
      .rst_sys_n      (rst_sys_n),
      .align_req      (sw_align_req | lnk_align_req),
      .clk_sys        (clk_sys),
      .tim_run        (tim_run),
      .tim_phase      (tim_phase),
      .tim_strobe     (tim_strobe),
      .tim_last       (tim_last),
      .tim_bc         (tim_bc),
      .tim_bcr_xing   (tim_bcr_xing),
      .tim_tick     (tim_tick),
      .tim_status_valid(tim_status_valid),
      .tim_align_pulse(tim_align_pulse),
      .tim_align_start(tim_align_start),
      .tim_align_pend (tim_align_pend)
  );

  tb_link_tx #(
      .LINK_TYPE(0)
  ) u_tx_b (
      .lnk_clk     (lnk_clk[0]),
      .lnk_data    (lnk_data[0]),
      .lnk_charisk (lnk_charisk[0]),
      .lnk_code_err(lnk_code_err[0]),
      .lnk_disp_err(lnk_disp_err[0])
  );

  tb_link_tx #(
      .LINK_TYPE(1)
  ) u_tx_e (
      .lnk_clk     (lnk_clk[1]),
      .lnk_data    (lnk_data[1]),
      .lnk_charisk (lnk_charisk[1]),
      .lnk_code_err(lnk_code_err[1]),
      .lnk_disp_err(lnk_disp_err[1])
  );

  // DEVICES UNDER TEST
  smp_link #(
      .LINK_TYPE(0)
  ) u_dut_b (
      .lnk_clk        (lnk_clk[0]),
      .lnk_rst_n      (lnk_rst_n[0]),
      .lnk_data       (lnk_data[0]),
      .lnk_charisk    (lnk_charisk[0]),
      .lnk_code_err   (lnk_code_err[0]),
      .lnk_disp_err   (lnk_disp_err[0]),
      .clk_sys        (clk_sys),
      .rst_sys_n      (rst_sys_n),
      .tim_run        (tim_run),
      .tim_phase      (tim_phase),
      .tim_strobe     (tim_strobe),
      .tim_last       (tim_last),
      .tim_bc         (tim_bc),
      .tim_bcr_xing   (tim_bcr_xing),
      .tim_tick     (tim_tick),
      .tim_status_valid(tim_status_valid),
      .tim_align_pulse(tim_align_pulse[0]),
      .tim_align_start(tim_align_start[0]),
      .tim_align_pend (tim_align_pend[0]),
      .cfg_wr_delay   (cfg_wr_delay[0]),
      .cfg_rd_offset  (cfg_rd_offset[0]),
      .cfg_bcid_ofs   (cfg_bcid_ofs[0]),
      .cfg_orbit_len  (cfg_orbit_len),
      .cfg_lock_loss  (cfg_lock_loss),
      .cfg_auto       (cfg_auto[0]),
      .cfg_prbs       (cfg_prbs[0]),
      .cfg_prbs15     (cfg_prbs15[0]),
      .reg_snap_req   (reg_snap_req[0]),
      .reg_cnt_clr    (reg_cnt_clr[0]),
      .reg_sticky_clr (reg_sticky_clr[0]),
      .reg_prbs_clr   (reg_prbs_clr[0]),
      .lnk_align_req  (lnk_align_req[0]),
      .lnk_rd_cand    (rd_cand_b),
      .lnk_frame_good (lnk_frame_good[0]),
      .lnk_frame_pass (lnk_frame_pass[0]),
      .lnk_err_evt    (lnk_err_evt[0]),
      .lnk_up         (lnk_up[0]),
      .lnk_status     (lnk_status[0]),
      .lnk_sticky     (lnk_sticky[0]),
      .lnk_count      (lnk_count[0]),
      .lnk_bcid       (lnk_bcid[0]),
      .lnk_prbs_status(lnk_prbs_status[0])
  );

  smp_link #(
      .LINK_TYPE(1)
  ) u_dut_e (
      .lnk_clk        (lnk_clk[1]),
      .lnk_rst_n      (lnk_rst_n[1]),
      .lnk_data       (lnk_data[1]),
      .lnk_charisk    (lnk_charisk[1]),
      .lnk_code_err   (lnk_code_err[1]),
      .lnk_disp_err   (lnk_disp_err[1]),
      .clk_sys        (clk_sys),
      .rst_sys_n      (rst_sys_n),
      .tim_run        (tim_run),
      .tim_phase      (tim_phase),
      .tim_strobe     (tim_strobe),
      .tim_last       (tim_last),
      .tim_bc         (tim_bc),
      .tim_bcr_xing   (tim_bcr_xing),
      .tim_tick     (tim_tick),
      .tim_status_valid(tim_status_valid),
      .tim_align_pulse(tim_align_pulse[1]),
      .tim_align_start(tim_align_start[1]),
      .tim_align_pend (tim_align_pend[1]),
      .cfg_wr_delay   (cfg_wr_delay[1]),
      .cfg_rd_offset  (cfg_rd_offset[1]),
      .cfg_bcid_ofs   (cfg_bcid_ofs[1]),
      .cfg_orbit_len  (cfg_orbit_len),
      .cfg_lock_loss  (cfg_lock_loss),
      .cfg_auto       (cfg_auto[1]),
      .cfg_prbs       (cfg_prbs[1]),
      .cfg_prbs15     (cfg_prbs15[1]),
      .reg_snap_req   (reg_snap_req[1]),
      .reg_cnt_clr    (reg_cnt_clr[1]),
      .reg_sticky_clr (reg_sticky_clr[1]),
      .reg_prbs_clr   (reg_prbs_clr[1]),
      .lnk_align_req  (lnk_align_req[1]),
      .lnk_rd_cand    (rd_cand_e),
      .lnk_frame_good (lnk_frame_good[1]),
      .lnk_frame_pass (lnk_frame_pass[1]),
      .lnk_err_evt    (lnk_err_evt[1]),
      .lnk_up         (lnk_up[1]),
      .lnk_status     (lnk_status[1]),
      .lnk_sticky     (lnk_sticky[1]),
      .lnk_count      (lnk_count[1]),
      .lnk_bcid       (lnk_bcid[1]),
      .lnk_prbs_status(lnk_prbs_status[1])
  );

  // CRC CHECK VALUE
  // "123456789" gives 8'hF4. Byte 0 is in bits 7:0, so the string is packed
  // in reverse.
  wire [7:0] crc_check;

  smp_crc8 #(
      .NUM_BYTES(9),
      .POLY     (8'h07),
      .INIT     (8'h00)
  ) u_crc_check (
      .crc_data(72'("987654321")),
      .crc_out (crc_check)
  );

  // CHECKERS
  bind smp_sync_buf smp_sync_buf_chk #(
      .NUM_CAND(NUM_CAND)
  ) u_sync_buf_chk (
      .lnk_clk        (lnk_clk),
      .lrx_rst_n      (lrx_rst_n),
      .lrx_eof_pos    (lrx_eof_pos),
      .lrx_eof_ok     (lrx_eof_ok),
      .cfg_wr_delay   (cfg_wr_delay),
      .clk_sys        (clk_sys),
      .rst_sys_n      (rst_sys_n),
      .tim_last       (tim_last),
      .tim_align_start(tim_align_start),
      .cfg_rd_offset  (cfg_rd_offset),
      .reg_snap_req   (reg_snap_req),
      .sbf_pulse_det  (sbf_pulse_det),
      .sbf_arm_cnt_r  (sbf_arm_cnt_r),
      .sbf_window     (sbf_window),
      .sbf_start      (sbf_start),
      .sbf_run_r      (sbf_run_r),
      .lrx_prbs_lock  (lrx_prbs_lock),
      .sbf_wr_ptr_r   (sbf_wr_ptr_r),
      .sbf_wr_bit_en  (sbf_wr_bit_en),
      .sbf_rd_ptr_r   (sbf_rd_ptr_r),
      .sbf_snap_req_r (sbf_snap_req_r),
      .sbf_snap_pend  (sbf_snap_pend)
  );

  bind smp_link_rx smp_link_rx_chk #(
      .NUM_CAND(NUM_CAND)
  ) u_link_rx_chk (
      .lnk_clk        (lnk_clk),
      .rst_n          (rst_n),
      .xing_rst_n     (xing_rst_n),
      .cfg_lock_loss  (cfg_lock_loss),
      .lrx_at_eof     (lrx_at_eof),
      .lrx_is_eof     (lrx_is_eof),
      .lrx_eof_bad    (lrx_eof_bad),
      .lrx_locked_r   (lrx_locked_r),
      .lrx_count_r    (lrx_count_r),
      .lrx_field_en   (lrx_field_en),
      .lrx_eof_pos    (lrx_eof_pos),
      .lrx_code_err_r (lrx_code_err_r),
      .lrx_frame_event(lrx_frame_event),
      .lrx_clear      (lrx_clear),
      .lrx_code_cnt_r (lrx_code_cnt_r),
      .lrx_frame_cnt_r(lrx_frame_cnt_r),
      .lrx_snap       (lrx_snap),
      .lrx_snap_req_s (lrx_snap_req_s),
      .lrx_snap_ack_r (lrx_snap_ack_r),
      .lrx_hold_r     (lrx_hold_r),
      .lrx_prbs_r     (lrx_prbs_r),
      .lrx_mode_change(lrx_mode_change),
      .lrx_prbs_err   (lrx_prbs_err),
      .lrx_prbs_event (lrx_prbs_event)
  );

  bind smp_link_rx tb_prbs_mode_mon u_mode_mon (
      .lnk_clk        (lnk_clk),
      .rst_n          (rst_n),
      .lrx_mode_change(lrx_mode_change),
      .lrx_prbs_r     (lrx_prbs_r),
      .lrx_prbs_lock  (lrx_prbs_lock),
      .lrx_locked     (lrx_locked)
  );

  // BOOKKEEPING
  int errors = 0;
  longint sys_cycles = 0;
  longint age[NLINK];  // crossing less the frame read, measured once after alignment
  int expect_code[NLINK];  // model of CODE_ERR and FRAME_ERR
  int expect_frame[NLINK];
  int reentries = 0;  // PRBS mode left while locked and entered before frame lock
  int pass_checks = 0;  // frame checks compared in cycle 0

  task automatic fail(input string reason);
    $display("FAIL: test-link %s", reason);
    $fatal(1);
  endtask

  task automatic error(input string msg);
    errors++;
    if (errors <= 20) $display("[%0t] ERROR %s", $realtime, msg);
    if (errors > 100) fail("too many errors");
  endtask

  // WATCHDOG
  always @(posedge clk_sys) begin
    sys_cycles <= sys_cycles + 1;
    if (sys_cycles > WATCHDOG_CYCLES) fail("cycle watchdog");
  end

  // MODEL ACCESS
  function automatic int num_cand(int l);
    return (l == 0) ? 2 : 4;
  endfunction

  function automatic logic [63:0] expected_cand(int l, longint f);
    logic [63:0] c = '0;
    for (int s = 0; s < num_cand(l); s++)
    c[16*s+:16] = (l == 0) ? u_tx_b.cand_word(f, s) : u_tx_e.cand_word(f, s);
    return c;
  endfunction

  function automatic logic [63:0] rd_cand(int l);
    return (l == 0) ? {32'h0, rd_cand_b} : rd_cand_e;
  endfunction

  task automatic set_fault(int l, longint f, fault_e ft);
    if (l == 0) u_tx_b.fault[f] = ft;
    else u_tx_e.fault[f] = ft;
  endtask

  function automatic fault_e fault_of(int l, longint f);
    if (l == 0) return u_tx_b.fault.exists(f) ? u_tx_b.fault[f] : FAULT_NONE;
    return u_tx_e.fault.exists(f) ? u_tx_e.fault[f] : FAULT_NONE;
  endfunction

  task automatic set_idle(int l, bit v);
    if (l == 0) u_tx_b.idle = v;
    else u_tx_e.idle = v;
  endtask

  task automatic set_stopped(int l, bit v);
    if (l == 0) u_tx_b.stopped = v;
    else u_tx_e.stopped = v;
  endtask

  task automatic set_burst(int l, longint from, longint to);
    if (l == 0) begin
      u_tx_b.burst_from = from;
      u_tx_b.burst_to   = to;
    end else begin
      u_tx_e.burst_from = from;
      u_tx_e.burst_to   = to;
    end
  endtask

  function automatic longint sample_time(int l, longint f, int w);
    return (l == 0) ? u_tx_b.sample_time(f, w) : u_tx_e.sample_time(f, w);
  endfunction

  function automatic longint edge_time(int l, longint k);
    return (l == 0) ? u_tx_b.edge_time(k) : u_tx_e.edge_time(k);
  endfunction

  function automatic longint first_edge_after(int l, longint t);
    return (l == 0) ? u_tx_b.first_edge_after(t) : u_tx_e.first_edge_after(t);
  endfunction

  // Frame whose words are sampled at and after time t.
  function automatic longint frame_after(int l, longint t);
    return (first_edge_after(l, t) + 7) / 8;
  endfunction

  // TIME
  function automatic longint cycle_end(longint x, int c);
    return u_tim.cycle_end(x, c);
  endfunction

  task automatic wait_until(longint t);
    longint n = now_fs();
    if (t > n) #((t - n) / 1000.0);
  endtask

  task automatic wait_xing(longint x);
    wait_until(u_tim.strobe_time(x) + 64'd200_000);
  endtask

  task automatic wait_sys(int n);
    repeat (n) @(posedge clk_sys);
    #100;
  endtask

  // REGISTER-SIDE PULSES
  task automatic pulse_snap(int l);
    @(posedge clk_sys);
    #300;
    reg_snap_req[l] = 1'b1;
    @(posedge clk_sys);
    #300;
    reg_snap_req[l] = 1'b0;
  endtask

  task automatic pulse_clear(int l);
    @(posedge clk_sys);
    #300;
    reg_cnt_clr[l] = 1'b1;
    @(posedge clk_sys);
    #300;
    reg_cnt_clr[l] = 1'b0;
  endtask

  task automatic clear_sticky(int l, logic [3:0] bits);
    @(posedge clk_sys);
    #300;
    reg_sticky_clr[l] = bits;
    @(posedge clk_sys);
    #300;
    reg_sticky_clr[l] = 4'h0;
  endtask

  // Snapshot and wait for the acknowledge. Returns {FRAME_ERR, CODE_ERR}.
  task automatic snapshot(int l, output logic [15:0] count);
    int n = 0;
    pulse_snap(l);
    while (lnk_status[l][ST_SNAP_PEND]) begin
      @(posedge clk_sys);
      if (++n > 200) begin
        error($sformatf("link %0d: snapshot never completed", l));
        break;
      end
    end
    #100;
    count = lnk_count[l];
  endtask

  task automatic check_counts(int l, string what);
    logic [15:0] count;
    snapshot(l, count);
    if (count !== {8'(expect_frame[l]), 8'(expect_code[l])})
      error($sformatf(
            "link %0d %s: FRAME_ERR %0d CODE_ERR %0d, expected %0d and %0d",
            l,
            what,
            count[15:8],
            count[7:0],
            expect_frame[l],
            expect_code[l]
            ));
  endtask

  task automatic wait_lock(int l, int xings);
    int n = 0;
    while (!lnk_status[l][ST_LOCK]) begin
      @(posedge clk_sys);
      if (++n > 11 * xings) fail($sformatf("link %0d never locked", l));
    end
  endtask

  task automatic wait_up(int l, int xings);
    int n = 0;
    while (!lnk_up[l]) begin
      @(posedge clk_sys);
      if (++n > 11 * xings) fail($sformatf("link %0d never up", l));
    end
  endtask

  // Align with WR_DELAY 4 and RD_OFFSET 4 (the middle of the buffer, clean
  // at any phase), then measure the frame age once from the port.
  task automatic align_link(int l);
    int issues = u_tim.issues[l];
    longint x;
    longint f;
    cfg_wr_delay[l]  = 3'd4;
    cfg_rd_offset[l] = 3'd4;
    @(posedge clk_sys);
    #300;
    sw_align_req[l] = 1'b1;
    @(posedge clk_sys);
    #300;
    sw_align_req[l] = 1'b0;
    wait (u_tim.issues[l] != issues);
    x = u_tim.issue_xing[l] + 6;
    wait_until(cycle_end(x, 0) - 64'd400_000);
    f = u_tx_b.frame_of({rd_cand(l) [23:16], rd_cand(l) [7:0]}, x);
    age[l] = x - f;
    cfg_bcid_ofs[l] = 12'(((age[l] % ORBIT) + ORBIT) % ORBIT);
    wait_up(l, 10);
    wait_xing(x + 2);
    clear_sticky(l, 4'hF);
  endtask

  // Reads of crossings x_from..x_to: the frame of age age[l], complete, and
  // frame_good unless the model gave that frame a fault. The unregistered
  // check is already there late in cycle 0.
  task automatic check_reads(int l, longint x_from, longint x_to, output int bad_frames);
    bad_frames = 0;
    for (longint x = x_from; x <= x_to; x++) begin
      longint f = x - age[l];
      fault_e ft = fault_of(l, f);
      bit good_exp = lnk_up[l] && (ft == FAULT_NONE);
      logic [63:0] c;
      wait_until(cycle_end(x, 0) - 64'd400_000);
      c = rd_cand(l);
      if (ft != FAULT_MISPLACED && c !== expected_cand(l, f))
        error($sformatf("link %0d xing %0d: wrong candidates", l, x));
      if (lnk_frame_pass[l] !== good_exp)
        error($sformatf(
              "link %0d xing %0d: frame check %b in cycle 0, expected %b (fault %s)",
              l,
              x,
              lnk_frame_pass[l],
              good_exp,
              ft.name()
              ));
      pass_checks++;
      wait_until(cycle_end(x, 0) + 64'd100_000);
      if (lnk_frame_good[l] !== good_exp)
        error($sformatf(
              "link %0d xing %0d: frame_good %b, expected %b (fault %s)",
              l,
              x,
              lnk_frame_good[l],
              good_exp,
              ft.name()
              ));
      if (!lnk_frame_good[l]) bad_frames++;
    end
  endtask

  // TESTS
  // Lock after the fourth K29.7 at one position, counted from the first
  // word the input register takes after the reset synchronizer releases.
  task automatic test_lock(int l);
    longint t_release;
    longint k_first;
    longint k_fourth;
    longint t_lock;
    longint t_seen = -1;
    int n = 0;
    @(posedge clk_sys);
    #300;
    lnk_rst_n[l] = 1'b0;
    wait_sys(10);
    @(posedge lnk_clk[l]);
    #500;
    lnk_rst_n[l] = 1'b1;
    t_release = now_fs();
    // Two edges release the synchronizer, the third is the first sample.
    k_first = first_edge_after(l, t_release) + 2;
    k_fourth = k_first;
    while (k_fourth % 8 != num_cand(l) + 1) k_fourth++;
    k_fourth += 24;
    t_lock = edge_time(l, k_fourth + 1);
    while (t_seen < 0) begin
      @(posedge clk_sys);
      if (lnk_status[l][ST_LOCK]) t_seen = now_fs();
      if (++n > 11 * 20) begin
        error($sformatf("link %0d: no lock", l));
        break;
      end
    end
    if (t_seen <= t_lock || t_seen > t_lock + 4 * (TSYS_NUM / 11))
      error($sformatf(
            "link %0d: lock seen %0d fs after the fourth K29.7 write edge", l, t_seen - t_lock));
    expect_code[l]  = 0;
    expect_frame[l] = 0;
  endtask

  // K29.7 at alternating positions never locks.
  task automatic test_no_lock(int l);
    longint f0;
    @(posedge clk_sys);
    #300;
    lnk_rst_n[l] = 1'b0;
    f0 = frame_after(l, now_fs());
    for (int i = 0; i < 40; i += 2) set_fault(l, f0 + i, FAULT_SHIFT);
    wait_sys(10);
    lnk_rst_n[l] = 1'b1;
    wait_sys(11 * 30);
    if (lnk_status[l][ST_LOCK]) error($sformatf("link %0d: locked on alternating K29.7", l));
    wait_lock(l, 40);
    expect_code[l]  = 0;
    expect_frame[l] = 0;
  endtask

  // One fault per frame type. Each costs exactly that frame and keeps lock.
  task automatic test_frame_faults(int l);
    fault_e kinds[6] = '{
        FAULT_CODE,
        FAULT_K_DATA,
        FAULT_BAD_PAD,
        FAULT_NO_EOF,
        FAULT_MISPLACED,
        FAULT_BAD_CRC
    };
    align_link(l);
    for (int i = 0; i < 6; i++) begin
      longint x0 = u_tim.xing + 12;
      longint f = x0 - age[l];
      int bad;
      logic [3:0] sticky_exp;
      set_fault(l, f, kinds[i]);
      if (kinds[i] == FAULT_CODE) expect_code[l]++;
      if (kinds[i] != FAULT_BAD_CRC) expect_frame[l]++;
      check_reads(l, x0 - 3, x0 + 3, bad);
      if (bad != 1) error($sformatf("link %0d %s: %0d bad frames", l, kinds[i].name(), bad));
      if (!lnk_status[l][ST_LOCK] || !lnk_up[l])
        error($sformatf("link %0d %s: lock or up lost", l, kinds[i].name()));
      case (kinds[i])
        FAULT_BAD_CRC: sticky_exp = 4'b0001;
        FAULT_NO_EOF, FAULT_MISPLACED: sticky_exp = {2'b01, 1'b0, lnk_sticky[l][STK_CRC]};
        default: sticky_exp = 4'b0100;
      endcase
      if (lnk_sticky[l] !== sticky_exp)
        error($sformatf(
              "link %0d %s: sticky %b, expected %b", l, kinds[i].name(), lnk_sticky[l], sticky_exp
              ));
      clear_sticky(l, 4'hF);
      check_counts(l, kinds[i].name());
    end
  endtask

  // A wrong BCID offset gives BCID_ERR with a good CRC, and the latch at BCR
  // keeps FRAME_OK.
  task automatic test_bcid(int l);
    longint x;
    int bad;
    logic [11:0] ofs = cfg_bcid_ofs[l];
    cfg_bcid_ofs[l] = 12'((ofs + 1) % ORBIT);
    x = u_tim.xing + 2;
    wait_xing(x);
    u_tim.bcr_req = 1'b1;
    wait_until(cycle_end(x + 1, 0) - 64'd400_000);
    if (lnk_frame_pass[l]) error($sformatf("link %0d: frame check passed with a wrong BCID", l));
    wait_until(cycle_end(x + 1, 1));
    if (lnk_frame_good[l]) error($sformatf("link %0d: frame_good with a wrong BCID", l));
    if (lnk_sticky[l] !== 4'b0010)
      error($sformatf("link %0d: sticky %b with a wrong BCID", l, lnk_sticky[l]));
    if (lnk_bcid[l] !== {1'b1, 1'b1, 12'(((x + 1 - age[l]) % ORBIT))})
      error($sformatf("link %0d: BCID latch %h", l, lnk_bcid[l]));
    cfg_bcid_ofs[l] = ofs;
    // A damaged frame at BCR is latched with FRAME_OK clear.
    x = u_tim.xing + 8;
    set_fault(l, x - age[l], FAULT_CODE);
    expect_code[l]++;
    expect_frame[l]++;
    wait_xing(x - 1);
    u_tim.bcr_req = 1'b1;
    wait_until(cycle_end(x, 1));
    if (lnk_bcid[l] !== {1'b1, 1'b0, 12'(((x - age[l]) % ORBIT))})
      error($sformatf("link %0d: BCID latch %h on a damaged frame", l, lnk_bcid[l]));
    // Frames across the orbit wrap, where BCID + offset reaches bc + ORBIT_LEN.
    // The flags of crossing x land at the end of its cycle 2.
    wait_until(cycle_end(x, 2));
    clear_sticky(l, 4'hF);
    check_reads(l, u_tim.xing + 2, u_tim.xing + ORBIT + 4, bad);
    if (bad != 0 || lnk_sticky[l] !== 4'b0000)
      error($sformatf("link %0d: %0d bad frames over the orbit wrap", l, bad));
  endtask

  // Counters: saturation, clear, snapshot and clear in one cycle, and code
  // errors on an idle line that count only in CODE_ERR.
  task automatic test_counters(int l);
    longint x0 = u_tim.xing + 4;
    logic [15:0] count;
    for (int i = 0; i < 300; i++) set_fault(l, x0 - age[l] + i, FAULT_CODE);
    wait_xing(x0 + 302);
    expect_code[l]  = 255;
    expect_frame[l] = 255;
    check_counts(l, "saturated");
    if (!lnk_status[l][ST_LOCK]) error($sformatf("link %0d: lock lost on code errors", l));

    // Snapshot and clear in the same cycle: the hold register takes the
    // values before the clear.
    @(posedge clk_sys);
    #300;
    reg_snap_req[l] = 1'b1;
    reg_cnt_clr[l]  = 1'b1;
    @(posedge clk_sys);
    #300;
    reg_snap_req[l] = 1'b0;
    reg_cnt_clr[l]  = 1'b0;
    wait_sys(20);
    if (lnk_count[l] !== 16'hFFFF)
      error($sformatf("link %0d: snapshot with clear %h", l, lnk_count[l]));
    expect_code[l]  = 0;
    expect_frame[l] = 0;
    check_counts(l, "after clear");

    // A second request while one is pending is ignored.
    @(posedge clk_sys);
    #300;
    reg_snap_req[l] = 1'b1;
    @(posedge clk_sys);
    #300;
    reg_snap_req[l] = 1'b0;
    wait_sys(1);
    pulse_snap(l);
    wait_sys(20);
    if (lnk_status[l][ST_SNAP_PEND])
      error($sformatf("link %0d: snapshot pending after a repeat", l));

    // Idle line: code errors count, frame errors do not (no lock).
    set_idle(l, 1'b1);
    wait_sys(11 * 8);
    if (lnk_status[l][ST_LOCK]) error($sformatf("link %0d: lock on an idle line", l));
    pulse_clear(l);
    wait_sys(10);
    set_burst(l, now_fs() + WORD_FS, now_fs() + 11 * WORD_FS - 1000);
    wait_sys(20);
    set_burst(l, -1, -1);
    expect_code[l]  = 10;
    expect_frame[l] = 0;
    check_counts(l, "idle burst");
    set_idle(l, 1'b0);
    wait_lock(l, 10);
    pulse_clear(l);
    wait_sys(10);
    expect_code[l] = 0;
  endtask

  // LOCK_LOSS - 1 bad frame periods in a row keep lock, LOCK_LOSS lose it.
  // The periods are bad through a missing or a misplaced end-of-frame word.
  task automatic test_lock_loss(int l, int lock_loss, fault_e kind);
    longint x0;
    int bad;
    bit lost;
    cfg_lock_loss = 4'(lock_loss);
    align_link(l);
    pulse_clear(l);
    expect_code[l] = 0;
    expect_frame[l] = 0;
    x0 = u_tim.xing + 6;
    for (int i = 0; i < lock_loss - 1; i++) set_fault(l, x0 - age[l] + i, kind);
    check_reads(l, x0 - 2, x0 + lock_loss + 2, bad);
    if (bad != lock_loss - 1) error($sformatf("link %0d: %0d bad frames", l, bad));
    if (!lnk_status[l][ST_LOCK] || !lnk_up[l])
      error($sformatf(
            "link %0d: lock lost after %0d bad periods (%s)", l, lock_loss - 1, kind.name()));
    expect_frame[l] += lock_loss - 1;
    check_counts(l, "before lock loss");
    clear_sticky(l, 4'hF);
    x0 = u_tim.xing + 6;
    for (int i = 0; i < lock_loss; i++) set_fault(l, x0 - age[l] + i, kind);
    // The link locks again four frames later, so the fall is watched for.
    lost = 1'b0;
    while (now_fs() < u_tim.strobe_time(
        x0 + lock_loss + 2
    )) begin
      @(posedge clk_sys);
      if (!lnk_status[l][ST_LOCK]) lost = 1'b1;
    end
    if (!lost) error($sformatf("link %0d: lock kept after %0d (%s)", l, lock_loss, kind.name()));
    if (lnk_status[l][ST_RUN] || lnk_up[l]) error($sformatf("link %0d: still running", l));
    if (!lnk_sticky[l][STK_DOWN]) error($sformatf("link %0d: LINK_DOWN not set", l));
    expect_frame[l] += lock_loss;
    check_counts(l, "at lock loss");
    wait_lock(l, 10);
    cfg_lock_loss = 4'd4;
  endtask

  // The link clock stops: SNAP_PEND stays set and the system side goes on.
  // A snapshot pending across a link reset completes after it with the
  // counters of after the reset.
  task automatic test_stopped_snapshot(int l);
    logic [15:0] count;
    longint x0 = u_tim.xing + 3;
    set_fault(l, x0 - age[l], FAULT_CODE);
    set_fault(l, x0 - age[l] + 1, FAULT_CODE);
    wait_xing(x0 + 3);
    expect_code[l] += 2;
    expect_frame[l] += 2;
    check_counts(l, "before the stop");
    set_stopped(l, 1'b1);
    pulse_snap(l);
    for (int i = 0; i < 11 * 60; i++) begin
      @(posedge clk_sys);
      if (!lnk_status[l][ST_SNAP_PEND])
        error($sformatf("link %0d: SNAP_PEND fell with no clock", l));
    end
    // The system side still serves register requests.
    clear_sticky(l, 4'hF);
    if (lnk_sticky[l][STK_CRC] || lnk_sticky[l][STK_RX])
      error($sformatf("link %0d: sticky clear not served with no clock", l));
    // Link reset while the clock is stopped, then the clock comes back
    // inside the reset.
    lnk_rst_n[l] = 1'b0;
    wait_sys(5);
    set_stopped(l, 1'b0);
    wait_sys(20);
    if (!lnk_status[l][ST_SNAP_PEND]) error($sformatf("link %0d: snapshot completed in reset", l));
    lnk_rst_n[l] = 1'b1;
    wait_sys(20);
    if (lnk_status[l][ST_SNAP_PEND]) error($sformatf("link %0d: snapshot not completed", l));
    if (lnk_count[l] !== 16'h0000)
      error($sformatf("link %0d: snapshot after reset %h", l, lnk_count[l]));
    expect_code[l]  = 0;
    expect_frame[l] = 0;
    wait_lock(l, 10);
  endtask

  // Requests in the first cycle after each reset ends.
  task automatic test_first_cycle(int l);
    logic [15:0] count;
    longint x0;
    align_link(l);
    x0 = u_tim.xing + 3;
    set_fault(l, x0 - age[l], FAULT_CODE);
    wait_xing(x0 + 2);
    expect_code[l]  = 1;
    expect_frame[l] = 1;
    check_counts(l, "before the system reset");

    // System reset alone: LNK_COUNT reads zero, the link counters run on,
    // and a snapshot in the first cycle afterwards reads them.
    @(posedge clk_sys);
    #300;
    rst_sys_n = 1'b0;
    wait_sys(3);
    if (lnk_count[l] !== 16'h0000)
      error($sformatf("link %0d: LNK_COUNT %h in system reset", l, lnk_count[l]));
    @(posedge clk_sys);
    rst_sys_n <= 1'b1;
    reg_snap_req[l] <= 1'b1;
    @(posedge clk_sys);
    #300;
    reg_snap_req[l] = 1'b0;
    if (!lnk_status[l][ST_SNAP_PEND])
      error($sformatf("link %0d: first-cycle snapshot not taken", l));
    wait_sys(20);
    if (lnk_status[l][ST_SNAP_PEND] || lnk_count[l] !== 16'h0101)
      error($sformatf("link %0d: first-cycle snapshot after system reset %h", l, lnk_count[l]));
    u_tim.start_req = 1'b1;
    wait (u_tim.run);

    // Link reset: the first-cycle snapshot waits for the receiver and reads
    // the counters after the reset.
    @(posedge clk_sys);
    #300;
    lnk_rst_n[l] = 1'b0;
    wait_sys(6);
    @(posedge clk_sys);
    lnk_rst_n[l] <= 1'b1;
    reg_snap_req[l] <= 1'b1;
    @(posedge clk_sys);
    #300;
    reg_snap_req[l] = 1'b0;
    wait_sys(20);
    if (lnk_status[l][ST_SNAP_PEND] || lnk_count[l] !== 16'h0000)
      error($sformatf("link %0d: first-cycle snapshot after link reset %h", l, lnk_count[l]));
    expect_code[l]  = 0;
    expect_frame[l] = 0;
    wait_lock(l, 10);
  endtask

  // A W1C clear in the cycle of a hardware set leaves the flag set.
  task automatic test_w1c(int l);
    longint x0;
    align_link(l);
    x0 = u_tim.xing + 3;
    for (int i = 0; i < 4; i++) set_fault(l, x0 - age[l] + i, FAULT_BAD_CRC);
    // Clear in cycle 2 of x0 + 1, the cycle that sets CRC_ERR again.
    wait_until(cycle_end(x0 + 1, 1) + 64'd300_000);
    reg_sticky_clr[l] = 4'b0001;
    @(posedge clk_sys);
    #300;
    reg_sticky_clr[l] = 4'b0000;
    if (!lnk_sticky[l][STK_CRC]) error($sformatf("link %0d: W1C won over a set", l));
    // Clear in cycle 5: the flag falls, then the next frame sets it again.
    wait_until(cycle_end(x0 + 2, 4) + 64'd300_000);
    reg_sticky_clr[l] = 4'b0001;
    @(posedge clk_sys);
    #300;
    reg_sticky_clr[l] = 4'b0000;
    if (lnk_sticky[l][STK_CRC]) error($sformatf("link %0d: W1C did not clear", l));
    wait_xing(x0 + 6);
    if (!lnk_sticky[l][STK_CRC]) error($sformatf("link %0d: CRC_ERR not set again", l));
    clear_sticky(l, 4'hF);
    wait_xing(x0 + 8);
    if (lnk_sticky[l] !== 4'b0000)
      error($sformatf("link %0d: sticky %b after the faults", l, lnk_sticky[l]));
  endtask

  // RESET VALUES
  // LNK_STATUS and LNK_BCID in the first cycles after each reset alone, with
  // the link clock running and stopped. After rst_sys_n the link is out of
  // the trigger and nothing is latched, and a stopped clock never makes it
  // alive. After lnk_rst_n the latched BCID stays.
  task automatic expect_quiet(int l, int cycles, logic [13:0] bcid, string what);
    for (int i = 0; i < cycles; i++) begin
      if (lnk_status[l][ST_UP] || lnk_status[l][ST_ALIVE] || lnk_status[l][ST_ALIGN_BUSY] ||
          lnk_status[l][ST_SNAP_PEND])
        error($sformatf("link %0d %s, cycle %0d: LNK_STATUS %h", l, what, i, lnk_status[l]));
      if (lnk_bcid[l] !== bcid)
        error($sformatf("link %0d %s, cycle %0d: LNK_BCID %h, expected %h", l, what, i, lnk_bcid[l],
                        bcid));
      @(posedge clk_sys);
      #300;
    end
  endtask

  task automatic sys_reset_pulse();
    @(posedge clk_sys);
    #300;
    rst_sys_n = 1'b0;
    wait_sys(3);
    @(posedge clk_sys);
    #300;
    rst_sys_n = 1'b1;
  endtask

  task automatic test_reset_values(int l);
    logic [13:0] latched;
    align_link(l);
    wait_xing(u_tim.xing + 2 * ORBIT + 2);
    latched = lnk_bcid[l];
    if (!latched[13]) error($sformatf("link %0d: no BCID latched before the reset test", l));

    // System reset, clock running: ALIVE only after a pointer toggle
    sys_reset_pulse();
    expect_quiet(l, 2, 14'h0000, "system reset, clock running");
    wait_sys(40);
    if (!lnk_status[l][ST_ALIVE]) error($sformatf("link %0d: not alive after the system reset", l));

    // System reset, clock stopped
    set_stopped(l, 1'b1);
    wait_sys(4);
    sys_reset_pulse();
    expect_quiet(l, 11 * 6, 14'h0000, "system reset, clock stopped");

    // Link reset, clock stopped: the reset is asserted without a clock
    lnk_rst_n[l] = 1'b0;
    wait_sys(4);
    lnk_rst_n[l] = 1'b1;
    expect_quiet(l, 11 * 2, 14'h0000, "link reset, clock stopped");
    if (!lnk_status[l][ST_RESET]) error($sformatf("link %0d: RESET clear without a link clock", l));
    set_stopped(l, 1'b0);
    u_tim.start_req = 1'b1;
    wait (u_tim.run);
    wait_lock(l, 10);

    // Link reset, clock running: the latched BCID stays
    align_link(l);
    wait_xing(u_tim.xing + 2 * ORBIT + 2);
    latched = lnk_bcid[l];
    @(posedge clk_sys);
    #300;
    lnk_rst_n[l] = 1'b0;
    wait_sys(6);
    if (lnk_status[l][ST_UP] || !lnk_status[l][ST_RESET])
      error($sformatf("link %0d: LNK_STATUS %h in link reset", l, lnk_status[l]));
    @(posedge clk_sys);
    lnk_rst_n[l] <= 1'b1;
    @(posedge clk_sys);
    #300;
    if (lnk_status[l][ST_UP] || lnk_status[l][ST_RUN] || lnk_bcid[l] !== latched)
      error($sformatf("link %0d: LNK_STATUS %h LNK_BCID %h after the link reset", l, lnk_status[l],
                      lnk_bcid[l]));
    wait_lock(l, 10);
  endtask

  // PRBS TEST
  task automatic set_prbs_tx(int l, int len);
    if (l == 0) u_tx_b.prbs_len = len;
    else u_tx_e.prbs_len = len;
  endtask

  task automatic set_prbs_zero(int l, bit v);
    if (l == 0) u_tx_b.prbs_zero = v;
    else u_tx_e.prbs_zero = v;
  endtask

  task automatic set_record(int l, bit v);
    if (l == 0) u_tx_b.record = v;
    else u_tx_e.record = v;
  endtask

  task automatic flip_word(int l, longint k, logic [15:0] bits);
    if (l == 0) u_tx_b.prbs_flip[k] = bits;
    else u_tx_e.prbs_flip[k] = bits;
  endtask

  task automatic k_word(int l, longint k, logic [1:0] flags);
    if (l == 0) u_tx_b.prbs_k[k] = flags;
    else u_tx_e.prbs_k[k] = flags;
  endtask

  task automatic code_word(int l, longint k, logic [1:0] flags);
    if (l == 0) u_tx_b.prbs_code[k] = flags;
    else u_tx_e.prbs_code[k] = flags;
  endtask

  function automatic bit sampled(int l, longint k, output logic [15:0] data,
                                 output logic [1:0] charisk, output logic [1:0] code);
    if (l == 0) begin
      if (!u_tx_b.rec_data.exists(k)) return 1'b0;
      data = u_tx_b.rec_data[k];
      charisk = u_tx_b.rec_charisk[k];
      code = u_tx_b.rec_code[k];
    end else begin
      if (!u_tx_e.rec_data.exists(k)) return 1'b0;
      data = u_tx_e.rec_data[k];
      charisk = u_tx_e.rec_charisk[k];
      code = u_tx_e.rec_code[k];
    end
    return 1'b1;
  endfunction

  // Reference checker from the PRBS test rules, with a bit-serial
  // prediction. It starts locked, with the word sampled at k_from - 1 as
  // history, and counts over the words sampled at k_from to k_to. Words from
  // k_pattern on are checked against len_new.
  task automatic prbs_model(int l, longint k_from, longint k_to, int len, longint k_pattern,
                            int len_new, output int count, output bit locked_end);
    logic [15:0] hist;
    logic [15:0] data;
    logic [1:0] charisk;
    logic [1:0] code;
    logic [31:0] bits;
    bit locked = 1'b1;
    bit err;
    int run = 0;
    int n;
    count = 0;
    locked_end = 1'b0;
    if (!sampled(l, k_from - 1, hist, charisk, code)) begin
      error($sformatf("link %0d: word %0d not recorded", l, k_from - 1));
      return;
    end
    for (longint k = k_from; k <= k_to; k++) begin
      n = (k >= k_pattern) ? len_new : len;
      if (!sampled(l, k, data, charisk, code)) begin
        error($sformatf("link %0d: word %0d not recorded", l, k));
        return;
      end
      bits[15:0] = hist;
      for (int i = 16; i < 32; i++) bits[i] = bits[i-n] ^ bits[i-n+1];
      err = (data != bits[31:16]) || (charisk != 2'b00) || (code != 2'b00) ||
          ((n == 15) ? (hist[15:1] == 15'd0) : (hist[15:9] == 7'd0));
      if (err || !locked) count++;
      if (locked) begin
        hist = bits[31:16];
        if (!err) run = 0;
        else if (run + 1 >= int'(cfg_lock_loss)) begin
          locked = 1'b0;
          run = 0;
        end else run++;
      end else begin
        hist = data;
        if (err) run = 0;
        else if (run == 7) begin
          locked = 1'b1;
          run = 0;
        end else run++;
      end
    end
    locked_end = locked;
  endtask

  task automatic prbs_clear(int l);
    @(posedge clk_sys);
    #300;
    reg_cnt_clr[l]  = 1'b1;
    reg_prbs_clr[l] = 1'b1;
    @(posedge clk_sys);
    #300;
    reg_cnt_clr[l]  = 1'b0;
    reg_prbs_clr[l] = 1'b0;
  endtask

  task automatic wait_prbs_lock(int l, int xings);
    int n = 0;
    while (!lnk_prbs_status[l][PRBS_ST_LOCK]) begin
      @(posedge clk_sys);
      if (++n > 11 * xings) fail($sformatf("link %0d: PRBS checker never locked", l));
    end
  endtask

  // Mode changes seen by the receiver of a link (tb_prbs_mode_mon)
  function automatic int mode_exits(int l);
    return (l == 0) ? u_dut_b.u_rx.u_mode_mon.exits : u_dut_e.u_rx.u_mode_mon.exits;
  endfunction

  function automatic int mode_entries(int l);
    return (l == 0) ? u_dut_b.u_rx.u_mode_mon.entries : u_dut_e.u_rx.u_mode_mon.entries;
  endfunction

  function automatic logic exit_was_locked(int l);
    return (l == 0) ? u_dut_b.u_rx.u_mode_mon.exit_locked : u_dut_e.u_rx.u_mode_mon.exit_locked;
  endfunction

  function automatic logic entry_was_unlocked(int l);
    return (l == 0) ? u_dut_b.u_rx.u_mode_mon.entry_unlocked :
        u_dut_e.u_rx.u_mode_mon.entry_unlocked;
  endfunction

  // Sets LNK_CFG.PRBS and waits until the receiver has changed mode.
  task automatic set_prbs_mode(int l, bit v, string what);
    int n = 0;
    int changes = v ? mode_entries(l) : mode_exits(l);
    @(posedge clk_sys);
    #300;
    cfg_prbs[l] = v;
    while ((v ? mode_entries(l) : mode_exits(l)) == changes) begin
      @(posedge clk_sys);
      if (++n > 44) fail($sformatf("link %0d %s: receiver never changed mode", l, what));
    end
  endtask

  // Clear on a clean locked line, then the snapshot once the line is clean
  // and locked again, so the exact clear and snapshot words do not matter.
  // Returns the first edge after the clear has reached the link.
  task automatic prbs_start(int l, string what, output longint k_clear);
    prbs_clear(l);
    wait_sys(11);
    k_clear = first_edge_after(l, now_fs());
    if (lnk_prbs_status[l][PRBS_ST_UNLOCKED])
      error($sformatf("link %0d %s: PRBS_UNLOCKED set after a clear while locked", l, what));
  endtask

  task automatic prbs_check(int l, longint k_clear, int len, longint k_pattern, int len_new,
                            int injected, bit lost, string what);
    logic [15:0] count;
    longint k_snap;
    int expect_count;
    bit locked_end;
    snapshot(l, count);
    k_snap = first_edge_after(l, now_fs()) - 1;
    prbs_model(l, k_clear, k_snap, len, k_pattern, len_new, expect_count, locked_end);
    if (!locked_end) error($sformatf("link %0d %s: reference checker not locked at the end", l, what));
    if (injected >= 0 && expect_count != injected)
      error($sformatf("link %0d %s: reference count %0d, %0d errored words sent", l, what,
                      expect_count, injected));
    if (count !== 16'(expect_count))
      error($sformatf("link %0d %s: count %0d, expected %0d", l, what, count, expect_count));
    if (lnk_prbs_status[l][PRBS_ST_UNLOCKED] !== lost)
      error($sformatf("link %0d %s: PRBS_UNLOCKED %b, expected %b", l, what,
                      lnk_prbs_status[l][PRBS_ST_UNLOCKED], lost));
  endtask

  task automatic test_prbs(int l, int len);
    int other = (len == 7) ? 15 : 7;
    longint k_clear;
    longint k0;
    longint k_change;
    longint x;

    // Entry: out of the trigger at once, no LINK_DOWN after the watchdog.
    set_record(l, 1'b1);
    @(posedge clk_sys);
    #300;
    cfg_prbs15[l] = (len == 15);
    cfg_prbs[l] = 1'b1;
    set_prbs_tx(l, len);
    wait_sys(2);
    if (lnk_up[l]) error($sformatf("link %0d: up in PRBS mode", l));
    wait_prbs_lock(l, 4);
    wait_xing(u_tim.xing + 6);
    if (lnk_status[l][ST_LOCK] || lnk_status[l][ST_RUN] || lnk_status[l][ST_UP] ||
        lnk_status[l][ST_ALIVE])
      error($sformatf("link %0d: LNK_STATUS %h in PRBS mode", l, lnk_status[l]));
    if (lnk_sticky[l][STK_DOWN]) error($sformatf("link %0d: LINK_DOWN set by PRBS mode", l));
    if (lnk_bcid[l] !== 14'd0) error($sformatf("link %0d: LNK_BCID %h in PRBS mode", l, lnk_bcid[l]));

    // Single errors, adjacent words, two bits in one word, K and code flags.
    prbs_start(l, "single errors", k_clear);
    k0 = k_clear + 24;
    flip_word(l, k0, 16'h0001);
    flip_word(l, k0 + 9, 16'h8000);
    flip_word(l, k0 + 10, 16'h0100);
    flip_word(l, k0 + 30, 16'h0420);
    k_word(l, k0 + 45, 2'b10);
    code_word(l, k0 + 60, 2'b01);
    for (int i = 0; i < 8; i++) flip_word(l, k0 + 100 + 37 * i, 16'h0001 << ((5 * i) % 16));
    wait_until(edge_time(l, k0 + 420));
    prbs_check(l, k_clear, len, k_clear, len, 14, 1'b0, "single and periodic errors");

    // A burst long enough to lose lock, an idle gap and zero words.
    prbs_start(l, "burst", k_clear);
    k0 = k_clear + 24;
    set_burst(l, edge_time(l, k0), edge_time(l, k0 + 19));
    wait_until(edge_time(l, k0 + 60));
    set_burst(l, -1, -1);
    set_idle(l, 1'b1);
    wait_xing(u_tim.xing + 2);
    set_idle(l, 1'b0);
    wait_prbs_lock(l, 4);
    set_prbs_zero(l, 1'b1);
    wait_xing(u_tim.xing + 2);
    if (lnk_prbs_status[l][PRBS_ST_LOCK])
      error($sformatf("link %0d: PRBS checker locked on zero words", l));
    set_prbs_zero(l, 1'b0);
    wait_prbs_lock(l, 4);
    wait_sys(22);
    prbs_check(l, k_clear, len, k_clear, len, -1, 1'b1, "burst, idle and zero words");

    // Pattern change while locked: lock is lost and every word counts until
    // the sender follows.
    prbs_start(l, "pattern change", k_clear);
    @(posedge clk_sys);
    #300;
    cfg_prbs15[l] = (other == 15);
    k_change = first_edge_after(l, now_fs());
    wait_xing(u_tim.xing + 3);
    if (lnk_prbs_status[l][PRBS_ST_LOCK])
      error($sformatf("link %0d: PRBS checker locked after a pattern change", l));
    set_prbs_tx(l, other);
    wait_prbs_lock(l, 4);
    wait_sys(22);
    prbs_check(l, k_clear, len, k_change, other, -1, 1'b1, "pattern change");
    @(posedge clk_sys);
    #300;
    cfg_prbs15[l] = (len == 15);
    set_prbs_tx(l, len);
    wait_xing(u_tim.xing + 2);
    wait_prbs_lock(l, 4);

    // Link reset in mid-test: the checker restarts unlocked and no LINK_DOWN.
    prbs_start(l, "link reset", k_clear);
    @(posedge clk_sys);
    #300;
    lnk_rst_n[l] = 1'b0;
    wait_sys(6);
    lnk_rst_n[l] = 1'b1;
    wait_sys(4);
    wait_prbs_lock(l, 4);
    if (!lnk_prbs_status[l][PRBS_ST_UNLOCKED])
      error($sformatf("link %0d: PRBS_UNLOCKED clear after a link reset", l));
    if (lnk_sticky[l][STK_DOWN]) error($sformatf("link %0d: LINK_DOWN set by a link reset", l));
    prbs_start(l, "after link reset", k_clear);
    wait_until(edge_time(l, k_clear + 40));
    prbs_check(l, k_clear, len, k_clear, len, 0, 1'b0, "after link reset");

    // Exit while the checker is locked and entry again before frame lock
    // returns. The lock flag falls one edge before the mode changes, and the
    // run flag of the write side must not move at either. The sender
    // follows each change once the receiver has made it, so the words in
    // between are never checked against the other mode. Frames run for 11
    // system cycles and the way into the link domain, less than the four
    // frame periods that frame lock takes.
    wait_prbs_lock(l, 4);
    set_prbs_mode(l, 1'b0, "exit while locked");
    if (!exit_was_locked(l))
      error($sformatf("link %0d: PRBS checker not locked at the exit from PRBS mode", l));
    set_prbs_tx(l, 0);
    wait_sys(11);
    if (lnk_status[l][ST_LOCK])
      error($sformatf("link %0d: LOCK set too soon after the exit from PRBS mode", l));
    set_prbs_mode(l, 1'b1, "entry before frame lock");
    if (!entry_was_unlocked(l))
      error($sformatf("link %0d: frame lock returned before PRBS mode was entered again", l));
    else reentries++;
    set_prbs_tx(l, len);
    wait_prbs_lock(l, 4);
    prbs_start(l, "entered again", k_clear);
    wait_until(edge_time(l, k_clear + 40));
    prbs_check(l, k_clear, len, k_clear, len, 0, 1'b0, "entered again before frame lock");

    // Exit: frames again, counters cleared, back by a software pulse.
    @(posedge clk_sys);
    #300;
    cfg_prbs[l] = 1'b0;
    cfg_prbs15[l] = 1'b0;
    set_prbs_tx(l, 0);
    set_record(l, 1'b0);
    wait_lock(l, 10);
    if (lnk_sticky[l][STK_DOWN]) error($sformatf("link %0d: LINK_DOWN set in PRBS mode", l));
    if (lnk_prbs_status[l] !== 2'b00)
      error($sformatf("link %0d: PRBS status %b after PRBS mode", l, lnk_prbs_status[l]));
    expect_code[l]  = 0;
    expect_frame[l] = 0;
    check_counts(l, "after PRBS mode");
    align_link(l);
    check_counts(l, "up after PRBS mode");
    if (lnk_bcid[l] !== 14'd0)
      error($sformatf("link %0d: LNK_BCID %h before a BCR after PRBS mode", l, lnk_bcid[l]));
    x = u_tim.xing + 2;
    wait_xing(x);
    u_tim.bcr_req = 1'b1;
    wait_until(cycle_end(x + 1, 1));
    if (lnk_bcid[l] !== {1'b1, 1'b1, 12'(((x + 1 - age[l]) % ORBIT))})
      error($sformatf("link %0d: BCID latch %h after PRBS mode", l, lnk_bcid[l]));
  endtask

  // MAIN
  initial begin
    for (int l = 0; l < NLINK; l++) begin
      cfg_wr_delay[l] = 3'd4;
      cfg_rd_offset[l] = 3'd4;
      cfg_bcid_ofs[l] = 12'd0;
      reg_sticky_clr[l] = 4'h0;
      expect_code[l] = 0;
      expect_frame[l] = 0;
    end
    u_tx_b.orbit = ORBIT;
    u_tx_e.orbit = ORBIT;
    u_tim.orbit  = ORBIT;
    u_tx_b.phase = 64'd51_093_750;
    u_tx_e.phase = 64'd57_343_750;
    #1;
    rst_sys_n = 1'b0;
    lnk_rst_n = '0;
    // Held until every link clock has had a few edges.
    wait_sys(40);
    rst_sys_n = 1'b1;
    lnk_rst_n = '1;
    wait_sys(4);
    u_tim.start_req = 1'b1;
    wait (u_tim.run);

    if (crc_check !== 8'hF4) error($sformatf("CRC check value %h", crc_check));
    for (int l = 0; l < NLINK; l++) begin
      $display("[%0t] link %0d: lock", $realtime, l);
      test_lock(l);
      test_no_lock(l);
      $display("[%0t] link %0d: frame faults", $realtime, l);
      test_frame_faults(l);
      $display("[%0t] link %0d: BCID check and latch", $realtime, l);
      test_bcid(l);
      $display("[%0t] link %0d: counters", $realtime, l);
      test_counters(l);
      $display("[%0t] link %0d: lock loss", $realtime, l);
      test_lock_loss(l, 4, FAULT_NO_EOF);
      test_lock_loss(l, 4, FAULT_MISPLACED);
      test_lock_loss(l, 2, FAULT_MISPLACED);
      test_lock_loss(l, 1, FAULT_NO_EOF);
      $display("[%0t] link %0d: stopped clock snapshot", $realtime, l);
      align_link(l);
      test_stopped_snapshot(l);
      $display("[%0t] link %0d: first cycle after reset", $realtime, l);
      test_first_cycle(l);
      $display("[%0t] link %0d: sticky W1C", $realtime, l);
      test_w1c(l);
      $display("[%0t] link %0d: PRBS test", $realtime, l);
      test_prbs(l, 7);
      test_prbs(l, 15);
      $display("[%0t] link %0d: reset values", $realtime, l);
      test_reset_values(l);
    end

    $display("cover: prbs_reentry_before_frame_lock %0d", reentries);
    $display("frame checks compared in cycle 0: %0d", pass_checks);
    if (pass_checks == 0) error("no frame check compared in cycle 0");
    if (errors != 0) fail($sformatf("%0d errors", errors));
    $display("PASS: test-link");
    $finish;
  end

endmodule
