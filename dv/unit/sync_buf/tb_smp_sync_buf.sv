// Synchronization buffer testbench: phase sweep with calibration, latency and offset maps, alignment corner cases.
`timescale 1ps / 1fs
// Times are 64-bit and mix freely with narrower fields, and the models use
// blocking assignments in their clocked processes.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
// Waits are computed from femtosecond times, and the checkers sample resets.
/* verilator lint_off ZERODLY */
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off PROCASSINIT */
// Not every caller of the check tasks uses all of their results.
/* verilator lint_off UNUSEDSIGNAL */
module tb_smp_sync_buf;
  import tb_link_pkg::*;

  localparam int NLINK = 2;  // link 0 barrel, link 1 endcap
  localparam int PHASE_STEPS = 160;  // one UI each over the crossing
  localparam longint UI_FS = 64'd156_250;
  localparam longint BASE_FS = 64'd50_000_000;  // link phase zero, on the strobe grid
  localparam longint LIMIT_FS = 64'd35_000_000;  // latency limit of the requirements
  localparam longint WATCHDOG_CYCLES = 64'd4_000_000;

  typedef enum int {
    CLEAN,
    MEET0,  // slot written before the cycle-0 capture
    MEET,   // slot written in cycles 1 to 4
    STALE   // slot not yet written since the pulse
  } read_class_e;

  // CLOCKS, RESETS AND CONFIGURATION
  // Resets start released and are asserted at 1 ps, so that every
  // asynchronous reset sees an edge from its random initial state.
  logic rst_sys_n = 1'b1;
  logic [NLINK-1:0] lnk_rst_n = '1;
  logic [NLINK-1:0] sw_align_req = '0;
  logic [2:0] cfg_wr_delay[NLINK];
  logic [2:0] cfg_rd_offset[NLINK];
  logic [11:0] cfg_bcid_ofs[NLINK];
  logic [11:0] cfg_orbit_len = 12'd3564;
  logic [3:0] cfg_lock_loss = 4'd4;
  logic [NLINK-1:0] cfg_auto = '0;
  logic [NLINK-1:0] reg_snap_req = '0;
  logic [NLINK-1:0] reg_cnt_clr = '0;
  logic [3:0] reg_sticky_clr[NLINK];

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
  wire [NLINK-1:0] lnk_frame_pass;  // the frame check before its register, not used here
  wire [NLINK-1:0] lnk_up;
  wire [8:0] lnk_status[NLINK];
  wire [3:0] lnk_sticky[NLINK];
  wire [2:0] lnk_err_evt[NLINK];  // for the calibration engine
  wire [15:0] lnk_count[NLINK];
  wire [13:0] lnk_bcid[NLINK];
  wire [1:0] lnk_prbs_status[NLINK];  // frame mode only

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
      .reg_snap_req   (reg_snap_req[0]),
      .reg_cnt_clr    (reg_cnt_clr[0]),
      .reg_sticky_clr (reg_sticky_clr[0]),
      .cfg_prbs       (1'b0),
      .cfg_prbs15     (1'b0),
      .reg_prbs_clr   (1'b0),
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
      .reg_snap_req   (reg_snap_req[1]),
      .reg_cnt_clr    (reg_cnt_clr[1]),
      .reg_sticky_clr (reg_sticky_clr[1]),
      .cfg_prbs       (1'b0),
      .cfg_prbs15     (1'b0),
      .reg_prbs_clr   (1'b0),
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
      .lrx_hold_r     (lrx_hold_r)
  );

  // BOOKKEEPING
  int errors = 0;
  longint sys_cycles = 0;

  // Alignment bookkeeping per link, filled from the models only.
  longint al_pulse_xing[NLINK];
  int al_delay[NLINK];
  int al_offset[NLINK];
  bit al_started[NLINK];
  longint al_arm_frame[NLINK];
  int al_arm_pos[NLINK];

  // Latency statistics of the minimum-latency runs, per link and delay.
  longint lat_min[NLINK][8];
  longint lat_max[NLINK][8];
  longint lat_cal_min[NLINK][8];
  longint lat_cal_max[NLINK][8];
  longint lat_all_max[NLINK];
  longint lat_all_min[NLINK];
  int delay_hist[NLINK][8];
  int coincide_inside[NLINK];
  int coincide_outside[NLINK];
  int points[NLINK];

  int last_delay[NLINK];  // calibrated delay of the last phase point

  // Map lines, written to sync_buf_map.txt.
  string map_line[NLINK][PHASE_STEPS];
  int cal_delay[NLINK][PHASE_STEPS];
  string off_map[NLINK][PHASE_STEPS];

  task automatic fail(input string reason);
    $display("FAIL: test-sync-buf %s", reason);
    $fatal(1);
  endtask

  task automatic error(input string msg);
    errors++;
    if (errors <= 20) $display("[%0t] ERROR %s", $realtime, msg);
    if (errors > 200) fail("too many errors");
  endtask

  // WATCHDOG
  always @(posedge clk_sys) begin
    sys_cycles <= sys_cycles + 1;
    if (sys_cycles > WATCHDOG_CYCLES) fail("cycle watchdog");
  end

  // LINK MODEL ACCESS
  function automatic int num_cand(int l);
    return (l == 0) ? 2 : 4;
  endfunction

  function automatic int eof_word(int l);
    return num_cand(l) + 1;
  endfunction

  function automatic longint tx_phase(int l);
    return (l == 0) ? u_tx_b.phase : u_tx_e.phase;
  endfunction

  task automatic set_tx_phase(int l, longint p);
    if (l == 0) u_tx_b.phase = p;
    else u_tx_e.phase = p;
  endtask

  function automatic longint edge_time(int l, longint k);
    return tx_phase(l) + k * WORD_FS;
  endfunction

  function automatic longint first_edge_after(int l, longint t);
    return (l == 0) ? u_tx_b.first_edge_after(t) : u_tx_e.first_edge_after(t);
  endfunction

  function automatic bit eof_intact(int l, longint f);
    return (l == 0) ? u_tx_b.eof_intact(f) : u_tx_e.eof_intact(f);
  endfunction

  function automatic longint eof_write_time(int l, longint f);
    return (l == 0) ? u_tx_b.eof_write_time(f) : u_tx_e.eof_write_time(f);
  endfunction

  function automatic longint first_write_time(int l, longint f);
    return (l == 0) ? u_tx_b.first_write_time(f) : u_tx_e.first_write_time(f);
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

  function automatic longint frame_of(logic [31:0] cand, longint near);
    return u_tx_b.frame_of({cand[23:16], cand[7:0]}, near);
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

  task automatic set_orbit(int orbit);
    cfg_orbit_len = 12'(orbit);
    u_tim.orbit   = orbit;
    u_tx_b.orbit  = orbit;
    u_tx_e.orbit  = orbit;
  endtask

  // TIME
  function automatic longint strobe_time(longint x);
    return u_tim.strobe_time(x);
  endfunction

  function automatic longint cycle_end(longint x, int c);
    return u_tim.cycle_end(x, c);
  endfunction

  task automatic wait_until(longint t);
    longint n = now_fs();
    if (t > n) #((t - n) / 1000.0);
  endtask

  task automatic wait_xing(longint x);
    wait_until(strobe_time(x) + 64'd200_000);
  endtask

  task automatic wait_sys(int n);
    repeat (n) @(posedge clk_sys);
    #100;
  endtask

  function automatic longint current_xing();
    return u_tim.xing;
  endfunction

  // ALIGNMENT
  // Request pulses on the given links and return the pulse crossing. Both
  // requests are raised in the same cycle, so they share one strobe.
  task automatic align(bit [NLINK-1:0] links, output longint pulse_xing);
    int issues_before[NLINK];
    @(posedge clk_sys);
    #300;
    for (int l = 0; l < NLINK; l++) issues_before[l] = u_tim.issues[l];
    sw_align_req = links;
    @(posedge clk_sys);
    #300;
    sw_align_req = '0;
    for (int l = 0; l < NLINK; l++) begin
      if (links[l]) wait (u_tim.issues[l] != issues_before[l]);
    end
    pulse_xing = u_tim.xing;
    for (int l = 0; l < NLINK; l++) begin
      if (links[l]) begin
        al_pulse_xing[l] = pulse_xing;
        al_delay[l] = cfg_wr_delay[l];
        al_offset[l] = cfg_rd_offset[l];
      end
    end
  endtask

  // Predicted start of the write side from the link model: the first
  // end-of-frame word sampled at edges E + 2 + d + j, j = 0..7.
  task automatic predict(int l);
    longint t_pulse = strobe_time(al_pulse_xing[l]) + PULSE_DELAY_FS;
    longint k_e = first_edge_after(l, t_pulse);
    al_started[l] = 1'b0;
    for (int j = 0; j < 8; j++) begin
      longint k = k_e + 2 + al_delay[l] + j;
      if (k % 8 == eof_word(l) && eof_intact(l, k / 8)) begin
        al_started[l]   = 1'b1;
        al_arm_frame[l] = k / 8;
        al_arm_pos[l]   = j;
        break;
      end
    end
    if (al_started[l] && al_arm_pos[l] == 0) coincide_inside[l]++;
    begin
      longint k_before = k_e + 1 + al_delay[l];
      if (k_before % 8 == eof_word(l)) coincide_outside[l]++;
    end
  endtask

  // Class of the read in crossing x, and the frame read when it is clean.
  function automatic read_class_e classify(int l, longint x, output longint f_read);
    int slot = int'((al_offset[l] + (x - al_pulse_xing[l])) % 8);
    longint s0 = strobe_time(x);
    longint s1 = cycle_end(x, 0);
    longint s5 = cycle_end(x, 4);
    bit meet0 = 1'b0;
    bit meet = 1'b0;
    f_read = -1;
    if (!al_started[l] || x < al_pulse_xing[l]) return STALE;
    for (int g = 0; g < 64; g++) begin
      longint f = al_arm_frame[l] + 1 + slot + 8 * g;
      longint first = first_write_time(l, f);
      if (first > s5) break;
      if (eof_write_time(l, f) <= s0) f_read = f;
      for (int w = 0; w <= eof_word(l); w++) begin
        longint t = first + w * WORD_FS;
        if (t > s0 && t <= s1) meet0 = 1'b1;
        else if (t > s1 && t <= s5) meet = 1'b1;
      end
    end
    if (meet0) return MEET0;
    if (meet) return MEET;
    if (f_read < 0) return STALE;
    return CLEAN;
  endfunction

  // Frame age (crossing less frame number) of the steady state. The age can
  // be negative, because frames and crossings are numbered from different
  // starts, so a read that is not clean returns NO_AGE.
  localparam longint NO_AGE = -(64'sd1 <<< 40);

  function automatic longint steady_age(int l);
    longint f;
    longint x = al_pulse_xing[l] + 16;
    if (classify(l, x, f) != CLEAN) return NO_AGE;
    return x - f;
  endfunction

  function automatic logic [11:0] age_ofs(longint age);
    longint orbit = longint'(cfg_orbit_len);
    return 12'(((age % orbit) + orbit) % orbit);
  endfunction

  // Checks crossings x_from..x_to of link l against the model. Clean reads
  // must show the predicted frame from cycle 0 to cycle 4 and pass
  // frame_good. Returns the number of clean reads and the latency range.
  task automatic check_reads(int l, longint x_from, longint x_to, bit expect_clean,
                             output int clean, output longint lmin, output longint lmax,
                             output string classes);
    clean = 0;
    lmin = 64'h7fff_ffff_ffff;
    lmax = 0;
    classes = "";
    for (longint x = x_from; x <= x_to; x++) begin
      longint f;
      read_class_e rc = classify(l, x, f);
      logic [63:0] c0;
      logic [63:0] c4;
      logic good;
      wait_until(cycle_end(x, 0) - 64'd400_000);
      c0 = rd_cand(l);
      wait_until(cycle_end(x, 0) + 64'd100_000);
      good = lnk_frame_good[l];
      wait_until(cycle_end(x, 4) - 64'd400_000);
      c4 = rd_cand(l);
      if (rc == CLEAN) begin
        longint latency = cycle_end(x, 0) - eof_write_time(l, f);
        longint f_seen = frame_of(c0[31:0], f);
        clean++;
        classes = {classes, "."};
        if (c0 !== expected_cand(l, f) || c4 !== expected_cand(l, f))
          error($sformatf("link %0d xing %0d: read frame %0d, expected %0d", l, x, f_seen, f));
        else begin
          // The latency comes from the frame identified at the port.
          latency = cycle_end(x, 0) - eof_write_time(l, f_seen);
          if (latency < lmin) lmin = latency;
          if (latency > lmax) lmax = latency;
        end
        if (lnk_up[l] && good !== 1'b1)
          error($sformatf("link %0d xing %0d: frame_good low on a clean read", l, x));
      end else begin
        classes = {classes, (rc == MEET0) ? "c" : (rc == MEET) ? "m" : "s"};
        if (expect_clean)
          error($sformatf("link %0d xing %0d: read not clean (%s)", l, x, rc.name()));
      end
    end
  endtask

  // Link reset with a PHY latency change, then wait for frame lock.
  task automatic phy_reset(bit [NLINK-1:0] links, longint new_phase[NLINK]);
    @(posedge clk_sys);
    #300;
    for (int l = 0; l < NLINK; l++) if (links[l]) lnk_rst_n[l] = 1'b0;
    wait_sys(6);
    for (int l = 0; l < NLINK; l++) if (links[l]) set_tx_phase(l, new_phase[l]);
    wait_sys(11);
    for (int l = 0; l < NLINK; l++) if (links[l]) lnk_rst_n[l] = 1'b1;
    wait_lock(links);
  endtask

  task automatic wait_lock(bit [NLINK-1:0] links);
    int timeout = 0;
    for (int l = 0; l < NLINK; l++) begin
      if (links[l]) begin
        while (!lnk_status[l][1]) begin
          @(posedge clk_sys);
          if (++timeout > 11 * 40) fail($sformatf("link %0d never locked", l));
        end
      end
    end
  endtask

  task automatic clear_sticky(int l);
    @(posedge clk_sys);
    #300;
    reg_sticky_clr[l] = 4'hF;
    @(posedge clk_sys);
    #300;
    reg_sticky_clr[l] = 4'h0;
  endtask

  // CALIBRATION OF ONE PHASE
  // Write-side sweep with RD_OFFSET 4, using the latched BCID of the device
  // as the procedure does. Every latched value is compared with the model.
  task automatic calibrate(output int d_cal[NLINK], output int c_found[NLINK]);
    logic [11:0] bcid_step0[NLINK];
    logic [11:0] age_now;
    bit found[NLINK];
    for (int l = 0; l < NLINK; l++) begin
      found[l]   = 1'b0;
      c_found[l] = 0;
    end
    for (int d = 0; d < 8; d++) begin
      longint p;
      longint x_bcr;
      for (int l = 0; l < NLINK; l++) begin
        cfg_wr_delay[l]  = 3'(d);
        cfg_rd_offset[l] = 3'd4;
      end
      align('1, p);
      for (int l = 0; l < NLINK; l++) predict(l);
      x_bcr = p + 6;
      wait_xing(x_bcr - 1);
      u_tim.bcr_req = 1'b1;
      wait_until(cycle_end(x_bcr, 1));
      for (int l = 0; l < NLINK; l++) begin
        longint f;
        read_class_e rc = classify(l, x_bcr, f);
        logic [13:0] latch = lnk_bcid[l];
        if (rc != CLEAN) error($sformatf("link %0d: calibration read not clean", l));
        else if (latch !== {1'b1, 1'b1, 12'(f % longint'(cfg_orbit_len))})
          error($sformatf(
                "link %0d delay %0d: latched %h, model BCID %0d",
                l,
                d,
                latch,
                f % longint'(cfg_orbit_len)
                ));
        // The BCR of the procedure comes at a fixed bunch count. Here it is
        // in crossing x_bcr, so the frame age stands in for the BCID.
        age_now = age_ofs(x_bcr - latch[11:0]);
        if (d == 0) bcid_step0[l] = age_now;
        else if (!found[l] && age_now != bcid_step0[l]) begin
          found[l]   = 1'b1;
          c_found[l] = d;
        end
      end
    end
    for (int l = 0; l < NLINK; l++) d_cal[l] = (c_found[l] + 4) % 8;
  endtask

  // Minimum-latency offset from the table of the specification.
  function automatic int min_latency_n(int d);
    return (16 + d + 7) / 8;
  endfunction

  // Usable window of crossings n from the pulse to the read of slot 0, from
  // the bin arithmetic: PHY one word late at the young edge, one word early
  // at the old edge, and the read lasting to the end of cycle 4.
  function automatic int window_n_max(int l, int d);
    // 8 n Tw + 5 Tsys <= (76 + d - NC) Tw, in units of Tw / 11
    return (11 * (76 + d - num_cand(l)) - 40) / 88;
  endfunction

  // Expected latency range of the table, in fs, at calibration.
  function automatic longint table_lat(int d, int n, bit late_edge, int shift);
    // End-of-frame written in (t0 + (14 + d + shift) Tw, t0 + (15 + d + shift) Tw]
    longint read_end = n * XING_FS + (TSYS_NUM + 5) / 11;
    longint early = (14 + d + shift) * WORD_FS;
    return late_edge ? read_end - early : read_end - early - WORD_FS;
  endfunction

  // One phase point: calibration, minimum latency at the reference phase and
  // one word either way, and the offset map.
  task automatic phase_point(int step);
    int d_cal[NLINK];
    int c_found[NLINK];
    longint age_ref[NLINK];
    longint p;
    longint ref_phase[NLINK];
    string lat_text[NLINK];
    for (int l = 0; l < NLINK; l++) begin
      ref_phase[l] = BASE_FS + step * UI_FS;
      lat_text[l]  = "";
    end

    // Move to the reference phase through a PHY reset.
    phy_reset('1, ref_phase);
    calibrate(d_cal, c_found);

    // MINIMUM LATENCY
    for (int shift = 0; shift < 3; shift++) begin
      longint run_phase[NLINK];
      int offs[3] = '{0, -1, 1};
      if (shift != 0) begin
        for (int l = 0; l < NLINK; l++) run_phase[l] = ref_phase[l] + offs[shift] * WORD_FS;
        phy_reset('1, run_phase);
      end
      for (int l = 0; l < NLINK; l++) begin
        cfg_wr_delay[l]  = 3'(d_cal[l]);
        cfg_rd_offset[l] = 3'((8 - min_latency_n(d_cal[l])) % 8);
      end
      align('1, p);
      for (int l = 0; l < NLINK; l++) begin
        predict(l);
        if (!al_started[l]) error($sformatf("link %0d: write side not started", l));
        if (shift == 0) begin
          if (al_arm_pos[l] != 3)
            error($sformatf("link %0d: calibration left window position %0d", l, al_arm_pos[l]));
          age_ref[l] = steady_age(l);
          cfg_bcid_ofs[l] = age_ofs(age_ref[l]);
        end else if (steady_age(l) != age_ref[l]) begin
          error($sformatf(
                "link %0d: frame age %0d after a PHY reset, %0d at calibration",
                l,
                steady_age(
                    l
                ),
                age_ref[l]
                ));
        end
      end
      wait_xing(p + 3);
      for (int l = 0; l < NLINK; l++) clear_sticky(l);
      fork
        begin : link_b
          run_min_latency(0, p, offs[shift], lat_text[0]);
        end
        begin : link_e
          run_min_latency(1, p, offs[shift], lat_text[1]);
        end
      join
    end

    // OFFSET MAP
    for (int l = 0; l < NLINK; l++) off_map[l][step] = "";
    for (int o = 0; o < 8; o++) begin
      for (int l = 0; l < NLINK; l++) cfg_rd_offset[l] = 3'(o);
      align('1, p);
      for (int l = 0; l < NLINK; l++) begin
        predict(l);
        if (steady_age(l) != NO_AGE) cfg_bcid_ofs[l] = age_ofs(steady_age(l));
      end
      fork
        begin : map_b
          map_offset(0, p, o, d_cal[0], off_map[0][step]);
        end
        begin : map_e
          map_offset(1, p, o, d_cal[1], off_map[1][step]);
        end
      join
    end

    for (int l = 0; l < NLINK; l++) begin
      last_delay[l] = d_cal[l];
      cal_delay[l][step] = d_cal[l];
      delay_hist[l][d_cal[l]]++;
      map_line[l][step] = $sformatf(
          "%3d %6.2f  c=%0d d=%0d o=%0d  %s  %s",
          step,
          step * UI_FS / 1.0e6,
          c_found[l],
          d_cal[l],
          (8 - min_latency_n(
              d_cal[l]
          )) % 8,
          lat_text[l],
          off_map[l][step]
      );
    end
  endtask

  task automatic run_min_latency(int l, longint p, int shift, inout string text);
    int clean;
    longint lmin;
    longint lmax;
    string classes;
    int d = al_delay[l];
    int n = min_latency_n(d);
    check_reads(l, p + 4, p + 19, 1'b1, clean, lmin, lmax, classes);
    if (lnk_sticky[l][2:0] != 3'b000)
      error($sformatf("link %0d: sticky %b in the minimum-latency run", l, lnk_sticky[l]));
    if (!lnk_up[l]) error($sformatf("link %0d: not up", l));
    if (clean > 0) begin
      if (lmax > LIMIT_FS) error($sformatf("link %0d: latency %0d fs over the limit", l, lmax));
      if (lmin < table_lat(
              d, n, 1'b0, (shift == 0) ? 0 : shift
          ) || lmax > table_lat(
              d, n, 1'b1, shift
          ))
        error($sformatf(
              "link %0d d=%0d shift %0d: latency %0d..%0d fs outside the table",
              l,
              d,
              shift,
              lmin,
              lmax
              ));
      if (lmax != lmin) error($sformatf("link %0d: latency varies within a run", l));
      if (shift == 0) begin
        if (lmin < lat_cal_min[l][d]) lat_cal_min[l][d] = lmin;
        if (lmax > lat_cal_max[l][d]) lat_cal_max[l][d] = lmax;
      end
      if (lmin < lat_min[l][d]) lat_min[l][d] = lmin;
      if (lmax > lat_max[l][d]) lat_max[l][d] = lmax;
      if (lmax > lat_all_max[l]) lat_all_max[l] = lmax;
      if (lmin < lat_all_min[l]) lat_all_min[l] = lmin;
      points[l]++;
    end
    text = {text, $sformatf("%5.2f ", lmax / 1.0e6)};
  endtask

  task automatic map_offset(int l, longint p, int o, int d, inout string text);
    int clean;
    longint lmin;
    longint lmax;
    string classes;
    int n = (8 - o) % 8;
    bit usable;
    // n counted in the range of the usable window
    if (n < min_latency_n(d)) n += 8;
    usable = (n <= window_n_max(l, d));
    wait_xing(p + 11);
    clear_sticky(l);
    check_reads(l, p + 12, p + 19, usable, clean, lmin, lmax, classes);
    if (clean == 8) begin
      if (lnk_sticky[l][2:0] != 3'b000)
        error($sformatf("link %0d offset %0d: sticky %b on clean reads", l, o, lnk_sticky[l]));
      text = {text, usable ? "." : "o"};
    end else begin
      text = {text, classes.substr(0, 0)};
    end
  endtask

  // CORNER CASES
  // Both links at the minimum-latency setting of the last calibration.
  task automatic setup_min_latency();
    longint p;
    for (int l = 0; l < NLINK; l++) begin
      cfg_wr_delay[l]  = 3'(last_delay[l]);
      cfg_rd_offset[l] = 3'((8 - min_latency_n(last_delay[l])) % 8);
    end
    align('1, p);
    for (int l = 0; l < NLINK; l++) begin
      predict(l);
      cfg_bcid_ofs[l] = age_ofs(steady_age(l));
    end
    wait_xing(p + 5);
  endtask

  // An idle line, then traffic again with auto-realign.
  task automatic test_idle();
    longint p;
    set_idle(0, 1'b1);
    cfg_auto[0] = 1'b1;
    wait_sys(11 * 8);
    if (lnk_status[0][1]) error("idle: lock kept on an idle line");
    clear_sticky(0);
    align(2'b01, p);
    wait_xing(p + 5);
    if (!lnk_status[0][3]) error("idle: START_MISSED not set");
    if (lnk_status[0][2]) error("idle: RUN set");
    if (lnk_up[0]) error("idle: link up");
    if (!lnk_sticky[0][3]) error("idle: LINK_DOWN not set");
    wait_sys(11 * 8);
    if (u_tim.issues[0] != 0 && u_tim.issue_xing[0] != p)
      error("idle: auto-realign pulsed without lock");
    set_idle(0, 1'b0);
    wait_lock(2'b01);
    wait_up(0, 40);
    check_steady(0, "idle recovery");
    cfg_auto[0] = 1'b0;
  endtask

  task automatic wait_up(int l, int xings);
    int n = 0;
    while (!lnk_up[l]) begin
      @(posedge clk_sys);
      if (++n > 11 * xings) begin
        error($sformatf("link %0d not up after %0d crossings", l, xings));
        return;
      end
    end
  endtask

  // After an auto-realign: the model is refreshed from the pulse the timing
  // unit issued, and eight crossings must read clean with the old age.
  task automatic check_steady(int l, string what);
    int clean;
    longint lmin;
    longint lmax;
    string classes;
    al_pulse_xing[l] = u_tim.issue_xing[l];
    al_delay[l] = cfg_wr_delay[l];
    al_offset[l] = cfg_rd_offset[l];
    predict(l);
    if (age_ofs(steady_age(l)) != cfg_bcid_ofs[l]) error($sformatf("%s: frame age moved", what));
    wait_xing(al_pulse_xing[l] + 4);
    clear_sticky(l);
    check_reads(l, al_pulse_xing[l] + 5, al_pulse_xing[l] + 12, 1'b1, clean, lmin, lmax, classes);
    if (lnk_sticky[l][2:0] != 3'b000) error($sformatf("%s: sticky %b", what, lnk_sticky[l]));
    if (lmax > LIMIT_FS) error($sformatf("%s: latency over the limit", what));
  endtask

  // A code-error burst destroys the end-of-frame word that would arm the
  // write side. The start is missed, lock is kept and auto-realign retries.
  task automatic test_burst(bit keep_eof);
    longint t0;
    longint k_e;
    longint k_a;
    int issues;
    cfg_auto[0] = 1'b1;
    wait_up(0, 10);
    issues = u_tim.issues[0];
    @(posedge clk_sys);
    #300;
    sw_align_req[0] = 1'b1;
    @(posedge clk_sys);
    #300;
    sw_align_req[0] = 1'b0;
    wait (tim_align_start[0]);
    t0  = strobe_time(current_xing() + 1);
    k_e = first_edge_after(0, t0 + PULSE_DELAY_FS);
    k_a = k_e + 2 + cfg_wr_delay[0];
    while (k_a % 8 != eof_word(0)) k_a++;
    if (keep_eof) set_burst(0, edge_time(0, k_a - 2) - 1000, edge_time(0, k_a - 1) + 1000);
    else set_burst(0, edge_time(0, k_a - 1) - 1000, edge_time(0, k_a + 1) + 1000);
    wait (u_tim.issues[0] != issues);
    wait_xing(u_tim.issue_xing[0] + 3);
    set_burst(0, -1, -1);
    if (!lnk_status[0][1]) error("burst: lock lost");
    if (keep_eof) begin
      if (lnk_status[0][3]) error("burst: START_MISSED with the end-of-frame word intact");
      wait_up(0, 10);
      check_steady(0, "burst before the end-of-frame word");
    end else begin
      if (!lnk_status[0][3]) error("burst: START_MISSED not set");
      // Auto-realign pulses again once the miss is seen.
      wait (u_tim.issues[0] >= issues + 2);
      wait_up(0, 20);
      check_steady(0, "burst over the end-of-frame word");
    end
    cfg_auto[0] = 1'b0;
  endtask

  // Link reset in mid-traffic, idle words after the release, then frames
  // again. Auto-realign brings the link back at the same frame age.
  task automatic test_reset_idle();
    cfg_auto = '1;
    wait_up(0, 10);
    wait_up(1, 10);
    wait_until(now_fs() + 64'd7_300_000);
    lnk_rst_n = '0;
    set_idle(0, 1'b1);
    set_idle(1, 1'b1);
    wait_sys(5);
    for (int l = 0; l < NLINK; l++) begin
      if (!lnk_status[l][0]) error("reset: RESET status not set");
      if (lnk_up[l]) error("reset: link still up");
      if (!lnk_sticky[l][3]) error("reset: LINK_DOWN not set");
    end
    wait_sys(20);
    lnk_rst_n = '1;
    wait_sys(11 * 10);
    if (lnk_up != '0) error("reset: link up on an idle line");
    set_idle(0, 1'b0);
    set_idle(1, 1'b0);
    wait_lock('1);
    wait_up(0, 20);
    wait_up(1, 20);
    fork
      check_steady(0, "reset with idle words, barrel");
      check_steady(1, "reset with idle words, endcap");
    join
    cfg_auto = '0;
  endtask

  // The link clock stops. The watchdog takes the link out within four
  // crossings of its last pointer toggle (plus the synchronizer delay), and
  // no stale frame passes frame_good while the bunch counter comes round to
  // them again at the shortest orbit. A pulse issued while the clock is
  // stopped must not bring the link back when the clock returns.
  task automatic test_stopped_clock();
    longint p;
    longint stop_time;
    longint drop_time = -1;
    set_orbit(16);
    for (int l = 0; l < NLINK; l++) begin
      al_delay[l] = cfg_wr_delay[l];
    end
    align('1, p);
    for (int l = 0; l < NLINK; l++) begin
      predict(l);
      cfg_bcid_ofs[l] = age_ofs(steady_age(l));
    end
    wait_xing(p + 8);
    if (lnk_up != '1 || lnk_frame_good != '1)
      error("stopped clock: link not running before the stop");
    wait_until(now_fs() + 64'd5_100_000);
    set_stopped(0, 1'b1);
    stop_time = u_tx_b.last_edge;
    for (int i = 0; i < 11 * 100; i++) begin
      @(posedge clk_sys);
      #100;
      if (drop_time < 0 && !lnk_up[0]) drop_time = now_fs();
      if (drop_time >= 0 && lnk_frame_good[0]) error("stopped clock: frame_good after the drop");
      if (!lnk_up[1] || !lnk_frame_good[1]) begin
        if (tim_phase == 4'd2) error("stopped clock: the other link was disturbed");
      end
    end
    if (drop_time < 0) error("stopped clock: link never dropped");
    else begin
      // Allowed: two tick intervals after the last pointer toggle, which
      // comes at most one crossing before the last edge, plus the
      // synchronizer and the watchdog register.
      longint limit = 5 * XING_FS + 4 * (TSYS_NUM / 11 + 1);
      $display("stopped clock: link left the trigger %0.2f crossings after its last edge",
               real'(drop_time - stop_time) / XING_FS);
      if (drop_time - stop_time > limit) error("stopped clock: dropped too late");
    end
    if (lnk_status[0][5]) error("stopped clock: ALIVE still set");
    if (!lnk_sticky[0][3]) error("stopped clock: LINK_DOWN not set");

    // Pulse while stopped, clock back once the pulse has ended
    begin
      int issues_before = u_tim.issues[0];
      @(posedge clk_sys);
      #300;
      sw_align_req[0] = 1'b1;
      @(posedge clk_sys);
      #300;
      sw_align_req[0] = 1'b0;
      wait (u_tim.issues[0] != issues_before);
      wait_sys(11);
      if (lnk_status[0][5]) error("stopped clock: ALIVE set by a pulse");
      set_stopped(0, 1'b0);
      for (int i = 0; i < 11 * 24; i++) begin
        @(posedge clk_sys);
        #100;
        if (lnk_up[0]) error("stopped clock: link up again without a pulse after its clock returned");
        if (lnk_frame_good[0]) error("stopped clock: frame_good without realignment");
      end
    end
    align(2'b01, p);
    predict(0);
    wait_up(0, 12);
    check_steady(0, "realign after the clock returned");
    set_orbit(3564);
  endtask

  // An alignment requested in the first cycle after each reset ends.
  task automatic test_first_cycle_align();
    longint p;
    // System reset: the request stays pending until the timing unit runs.
    @(posedge clk_sys);
    #300;
    rst_sys_n = 1'b0;
    wait_sys(5);
    @(posedge clk_sys);
    rst_sys_n <= 1'b1;
    sw_align_req <= '1;
    @(posedge clk_sys);
    #300;
    sw_align_req = '0;
    if (tim_align_pend != '1) error("first cycle: request after the system reset not pending");
    if (lnk_up != '0) error("first cycle: link up after a system reset");
    // Reset values: no pointer toggle can have been seen yet
    for (int l = 0; l < NLINK; l++) begin
      if (lnk_status[l][5] || lnk_status[l][7] || lnk_status[l][8])
        error($sformatf("first cycle: link %0d LNK_STATUS %h after the system reset", l,
                        lnk_status[l]));
    end
    wait_sys(30);
    u_tim.start_req = 1'b1;
    wait (u_tim.issues[0] != 0 || u_tim.run);
    wait_sys(11 * 6);
    p = u_tim.issue_xing[0];
    for (int l = 0; l < NLINK; l++) begin
      al_pulse_xing[l] = u_tim.issue_xing[l];
      al_delay[l] = cfg_wr_delay[l];
      al_offset[l] = cfg_rd_offset[l];
      predict(l);
      cfg_bcid_ofs[l] = age_ofs(steady_age(l));
    end
    wait_up(0, 10);
    wait_up(1, 10);
    check_steady(0, "align after system reset");

    // Link reset: the request in the first cycle finds the link unlocked,
    // so the start is missed, and auto-realign recovers it.
    @(posedge clk_sys);
    #300;
    lnk_rst_n[0] = 1'b0;
    wait_sys(8);
    @(posedge clk_sys);
    lnk_rst_n[0] <= 1'b1;
    sw_align_req[0] <= 1'b1;
    @(posedge clk_sys);
    #300;
    sw_align_req[0] = 1'b0;
    wait_sys(11 * 5);
    if (!lnk_status[0][3]) error("first cycle: align right after a link reset did not miss");
    cfg_auto[0] = 1'b1;
    wait_up(0, 30);
    check_steady(0, "align after link reset");
    cfg_auto[0] = 1'b0;
  endtask

  // MAIN
  initial begin
    int fd;
    int stride;
    int first_step;
    for (int l = 0; l < NLINK; l++) begin
      cfg_wr_delay[l] = 3'd4;
      cfg_rd_offset[l] = 3'd4;
      cfg_bcid_ofs[l] = 12'd0;
      reg_sticky_clr[l] = 4'h0;
      lat_all_max[l] = 0;
      lat_all_min[l] = 64'h7fff_ffff_ffff;
      for (int d = 0; d < 8; d++) begin
        lat_min[l][d] = 64'h7fff_ffff_ffff;
        lat_max[l][d] = 0;
        lat_cal_min[l][d] = 64'h7fff_ffff_ffff;
        lat_cal_max[l][d] = 0;
      end
    end
    #1;
    rst_sys_n = 1'b0;
    lnk_rst_n = '0;
    // Held until every link clock has had a few edges.
    wait_sys(50);
    rst_sys_n = 1'b1;
    lnk_rst_n = '1;
    wait_sys(4);
    u_tim.start_req = 1'b1;
    wait (u_tim.run);
    wait_lock('1);

    // PHASE SWEEP
    // +stride=N samples every Nth phase only, for quick runs by hand.
    if (!$value$plusargs("stride=%d", stride)) stride = 1;
    if (!$value$plusargs("first=%d", first_step)) first_step = 0;
    for (int step = first_step; step < PHASE_STEPS; step += stride) phase_point(step);

    // CORNER CASES
    setup_min_latency();
    $display("[%0t] %s", $realtime, "test_idle()");
    test_idle();
    $display("[%0t] %s", $realtime, "test_burst(1'b1)");
    test_burst(1'b1);
    $display("[%0t] %s", $realtime, "test_burst(1'b0)");
    test_burst(1'b0);
    $display("[%0t] %s", $realtime, "test_reset_idle()");
    test_reset_idle();
    $display("[%0t] %s", $realtime, "test_stopped_clock()");
    test_stopped_clock();
    wait_lock('1);
    $display("[%0t] %s", $realtime, "test_first_cycle_align()");
    test_first_cycle_align();

    // MAP
    fd = $fopen("sync_buf_map.txt", "w");
    for (int l = 0; l < NLINK; l++) begin
      $fdisplay(fd, "%s link: step, phase (ns), write-side step c, WR_DELAY, RD_OFFSET,",
                (l == 0) ? "barrel" : "endcap");
      $fdisplay(fd, "latency (ns) at calibration and one word early and late, offsets 0..7");
      $fdisplay(fd, "(. usable and clean, o clean outside the usable window, c/m overlap in");
      $fdisplay(fd, "cycle 0 / cycles 1..4, s stale)");
      for (int step = 0; step < PHASE_STEPS; step++) $fdisplay(fd, "%s", map_line[l][step]);
    end
    $fclose(fd);
    for (int l = 0; l < NLINK; l++) print_compact(l);

    $display("coincidence: pulse on the end-of-frame word inside %0d/%0d, edge before %0d/%0d",
             coincide_inside[0], coincide_inside[1], coincide_outside[0], coincide_outside[1]);
    if (coincide_inside[0] == 0 || coincide_inside[1] == 0 || coincide_outside[0] == 0 ||
        coincide_outside[1] == 0)
      error("coincidence cases not reached");
    if (errors != 0) fail($sformatf("%0d errors", errors));
    $display("PASS: test-sync-buf");
    $finish;
  end

  // Compact map: one row per word of the reference phase, one column per UI.
  task automatic print_compact(int l);
    $display("%s link, WR_DELAY after calibration (rows: phase word, columns: UI 0..19)",
             (l == 0) ? "barrel" : "endcap");
    for (int row = 0; row < 8; row++) begin
      string s = $sformatf("  %5.2f ns ", row * 3.125);
      for (int col = 0; col < 20; col++) s = {s, $sformatf("%0d", cal_delay[l][row*20+col])};
      $display("%s", s);
    end
    $display("%s link, offsets 0..7 at the reference phase, first UI of each word:",
             (l == 0) ? "barrel" : "endcap");
    for (int row = 0; row < 8; row++) $display("  %5.2f ns  %s", row * 3.125, off_map[l][row*20]);
    for (int d = 0; d < 8; d++) begin
      if (lat_max[l][d] > 0)
        $display(
            "  d=%0d n=%0d latency %5.2f..%5.2f ns at calibration, %5.2f..%5.2f ns with +-1 word (%0d phases)",
            d,
            min_latency_n(
                d
            ),
            lat_cal_min[l][d] / 1.0e6,
            lat_cal_max[l][d] / 1.0e6,
            lat_min[l][d] / 1.0e6,
            lat_max[l][d] / 1.0e6,
            delay_hist[l][d]
        );
    end
    $display("  latency over the sweep %5.2f..%5.2f ns in %0d runs", lat_all_min[l] / 1.0e6,
             lat_all_max[l] / 1.0e6, points[l]);
  endtask

endmodule
