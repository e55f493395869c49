// Unit testbench of smp_calib with behavioural link models and an independent result model.
`timescale 1ns / 1ps

module tb_smp_calib;

  localparam int NB = 8;
  localparam int NE = 16;
  localparam int NL = NB + NE;
  localparam int MAX_PULSES = 64;
  localparam logic [9:0] A_CFG = 10'd0;
  localparam logic [9:0] A_CMD = 10'd1;
  localparam logic [9:0] A_STATUS = 10'd2;
  localparam logic [9:0] A_STICKY = 10'd3;
  localparam logic [9:0] A_SEL = 10'd4;
  localparam logic [9:0] A_LAST = 10'd8;
  localparam logic [9:0] A_AGES = 10'd9;
  localparam logic [9:0] A_RESULT = 10'h40;

  // result codes
  localparam int NONE = 0, DONE = 1, NO_BORDER = 2, NO_WINDOW = 3, TARGET_OUTSIDE = 4;
  localparam int LINK_ERRORS = 5, TIMEOUT = 6, PENDING = 7;

  // pulse outcomes
  typedef enum int {
    GOOD,
    BAD_FOK,
    BAD_RX,
    BAD_MISSED,
    BAD_DOWN,
    BAD_NOUP,
    BAD_PHASE,
    BAD_STUCK
  } outcome_t;

  // CLOCK, RESET AND TIMING MODEL
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int orbit_len = 16;
  int bc_load = 0;
  int trig_age = 0;
  bit bcr_on = 1'b1;
  bit run_on = 1'b1;

  logic tim_run;
  logic tim_strobe;
  logic tim_last;
  logic [3:0] tim_phase;
  logic [11:0] tim_bc;
  logic tim_bcr_xing;
  logic tim_bcr_phase_err;
  int phase_err_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_phase <= 4'd0;
      tim_bc <= 12'd0;
      tim_bcr_xing <= 1'b0;
      tim_bcr_phase_err <= 1'b0;
    end else begin
      tim_bcr_phase_err <= 1'b0;
      if (phase_err_req > 0 && tim_phase == 4'd5) tim_bcr_phase_err <= 1'b1;
      if (run_on) begin
        tim_phase <= (tim_phase == 4'd10) ? 4'd0 : tim_phase + 4'd1;
        if (tim_phase == 4'd10) begin
          int next;
          next = (int'(tim_bc) + 1 >= orbit_len) ? 0 : int'(tim_bc) + 1;
          tim_bc <= 12'(next);
          tim_bcr_xing <= bcr_on && next == bc_load;
        end
      end
    end
  end

  assign tim_run = run_on && rst_n;
  assign tim_strobe = tim_run && tim_phase == 4'd0;
  assign tim_last = tim_run && tim_phase == 4'd10;

  // DUT
  logic [9*NL-1:0] lnk_status;
  logic [14*NL-1:0] lnk_bcid;
  logic [3*NL-1:0] lnk_err_evt;
  logic [9:0] rbus_addr = '0;
  logic [31:0] rbus_wdata = '0;
  logic [31:0] rbus_wmask = '0;
  logic rbus_cal_wr = 1'b0;
  logic [31:0] rbus_cal_rdata;
  logic rbus_cal_refuse;
  logic cal_irq;
  logic cal_cfg_wr;
  logic [6:0] cal_cfg_link;
  logic [3:0] cal_cfg_en;
  logic cal_cfg_mask;
  logic [2:0] cal_cfg_wr_delay;
  logic [2:0] cal_cfg_rd_offset;
  logic [11:0] cal_cfg_bcid_ofs;
  logic [NL-1:0] cal_align_req;
  logic [NL-1:0] cal_active;
  logic [NL-1:0] cfg_mask_vec;
  logic [3*NL-1:0] cfg_delay_vec;
  logic [3*NL-1:0] cfg_offset_vec;
  logic [12*NL-1:0] cfg_bcid_ofs_vec;
  logic [NL-1:0] lnk_in_use_vec;

  smp_calib #(
      .NUM_BARREL(NB),
      .NUM_ENDCAP(NE)
  ) u_dut (
      .clk_sys          (clk),
      .rst_sys_n        (rst_n),
      .tim_run          (tim_run),
      .tim_strobe       (tim_strobe),
      .tim_last         (tim_last),
      .tim_phase        (tim_phase),
      .tim_bc           (tim_bc),
      .tim_bcr_xing     (tim_bcr_xing),
      .tim_bcr_phase_err(tim_bcr_phase_err),
      .cfg_orbit_len    (12'(orbit_len)),
      .cfg_bc_load      (12'(bc_load)),
      .cfg_trig_age     (12'(trig_age)),
      .lnk_status       (lnk_status),
      .lnk_bcid         (lnk_bcid),
      .lnk_err_evt      (lnk_err_evt),
      .cfg_mask         (cfg_mask_vec),
      .cfg_wr_delay     (cfg_delay_vec),
      .cfg_rd_offset    (cfg_offset_vec),
      .cfg_bcid_ofs     (cfg_bcid_ofs_vec),
      .lnk_in_use       (lnk_in_use_vec),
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

  // SCENARIO PER LINK
  int sc_border[NL];  // c, 0 when the BCID never changes
  int sc_broken[NL];  // step with a lone BCID change, 0 for none
  int sc_abase[NL];
  int sc_window[NL];  // error-free offsets from o_min on, 0 for none
  int sc_jump[NL];  // scan step with a wrong age, 0 for none
  bit sc_frame_bad[NL];  // offsets outside the window damage the latched frame
  bit sc_reset[NL];  // link held in reset
  int sc_busy_start[NL];  // ALIGN_BUSY crossings left from before the run
  outcome_t sc_pulse[NL][MAX_PULSES];

  // LINK CONFIGURATION, written by the engine only
  int cfg_mask[NL];
  int cfg_delay[NL];
  int cfg_offset[NL];
  int cfg_bcid_ofs[NL];

  // Admission as the register file forms it: one cycle after the fields,
  // and held low while the engine holds the link.
  always_comb begin
    for (int l = 0; l < NL; l++) begin
      cfg_mask_vec[l] = cfg_mask[l][0];
      cfg_delay_vec[3*l+:3] = 3'(cfg_delay[l]);
      cfg_offset_vec[3*l+:3] = 3'(cfg_offset[l]);
      cfg_bcid_ofs_vec[12*l+:12] = 12'(cfg_bcid_ofs[l]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lnk_in_use_vec <= '0;
    end else begin
      for (int l = 0; l < NL; l++)
        lnk_in_use_vec[l] <= cfg_mask[l] == 0 && cfg_bcid_ofs[l] == trig_age && !cal_active[l];
    end
  end

  function automatic int mod(int a, int m);
    int r = a % m;
    return (r < 0) ? r + m : r;
  endfunction

  function automatic int offset_min(int delay);
    return (delay == 0) ? 6 : 5;
  endfunction

  function automatic int final_delay(int l);
    return mod(sc_border[l] + 4, 8);
  endfunction

  // Frame age the link shows for a delay and offset.
  function automatic int link_age(int l, int delay, int offset);
    int k = mod(offset_min(final_delay(l)) - offset, 8);
    int age = sc_abase[l] + k;
    if (sc_broken[l] != 0) age -= (delay == sc_broken[l]) ? 1 : 0;
    else if (sc_border[l] != 0) age -= (delay >= sc_border[l]) ? 1 : 0;
    if (sc_jump[l] != 0 && k == sc_jump[l]) age += 2;
    return mod(age, orbit_len);
  endfunction

  function automatic bit offset_bad(int l, int offset);
    int k = mod(offset_min(final_delay(l)) - offset, 8);
    int k4 = mod(offset_min(final_delay(l)) - 4, 8);
    return k >= sc_window[l] && !(k == k4 && k4 > sc_window[l]);
  endfunction

  // LINK MODELS
  int early_errors;
  bit m_pend[NL];
  bit m_issued[NL];
  int m_left[NL];  // busy crossings left after the pulse
  int m_pulse[NL];
  outcome_t m_out[NL];
  bit m_rx_done[NL];
  bit m_latch_ok[NL];
  int m_latch_bcid[NL];
  bit m_alive[NL];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < NL; l++) begin
        m_pend[l] <= 1'b0;
        m_issued[l] <= 1'b0;
        m_left[l] <= 0;
        m_latch_ok[l] <= 1'b0;
        m_latch_bcid[l] <= 0;
        m_alive[l] <= 1'b1;
      end
      early_errors <= 0;
    end else begin
      for (int l = 0; l < NL; l++) begin
        bit issue;
        issue = tim_last && m_pend[l];
        if (cal_align_req[l]) m_pend[l] <= 1'b1;
        else if (issue) m_pend[l] <= 1'b0;
        if (issue) begin
          m_issued[l] <= 1'b1;
          m_out[l] <= (m_pulse[l] < MAX_PULSES) ? sc_pulse[l][m_pulse[l]] : GOOD;
          m_left[l] <= (m_pulse[l] < MAX_PULSES && sc_pulse[l][m_pulse[l]] == BAD_STUCK) ? 40 :
              2 + mod(l + m_pulse[l], 7);
          m_pulse[l] <= m_pulse[l] + 1;
          m_rx_done[l] <= 1'b0;
          m_alive[l] <= 1'b1;
        end else if (tim_last && m_left[l] > 0) begin
          m_left[l] <= m_left[l] - 1;
        end
        if (tim_strobe && tim_bcr_xing) begin
          m_latch_bcid[l] <= mod(bc_load - link_age(l, cfg_delay[l], cfg_offset[l]), orbit_len);
          m_latch_ok[l] <= !(m_out[l] == BAD_FOK) &&
              !(sc_frame_bad[l] && offset_bad(l, cfg_offset[l]) &&
                cfg_delay[l] == final_delay(l) && scan_phase[l]);
        end
        if (m_out[l] == BAD_DOWN && !m_busy(l) && tim_phase == 4'd3) m_alive[l] <= 1'b0;

        // A pulse from before the run must end before the first request
        // and the first WR_DELAY write. Only the restore, which writes all
        // four fields, may request under it, and it must keep WR_DELAY.
        if (m_pulse[l] == 0 && m_busy(l)) begin
          bit here_write;
          bit restore_write;
          here_write = cal_cfg_wr && int'(cal_cfg_link) == l;
          restore_write = here_write && cal_cfg_en == 4'hF;
          if ((cal_align_req[l] && !restore_write) || (here_write && cal_cfg_en[1] && !restore_write) ||
              (restore_write && int'(cal_cfg_wr_delay) != cfg_delay[l])) begin
            $display("ERROR: link %0d written or pulsed while a pulse from before the run is busy", l);
            early_errors <= early_errors + 1;
          end
        end
        if (tim_strobe && !m_busy(l) && m_out[l] == BAD_RX) m_rx_done[l] <= 1'b1;
      end
    end
  end

  bit scan_phase[NL];  // the engine has reached the scan of this link

  function automatic bit m_busy(int l);
    return m_pend[l] || m_left[l] > 0;
  endfunction

  function automatic bit m_up(int l);
    return m_issued[l] && !m_busy(l) && !sc_reset[l] && m_alive[l] && m_out[l] != BAD_NOUP &&
        !(m_out[l] == BAD_MISSED);
  endfunction

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      logic [8:0] st;
      bit up;
      st = '0;
      up = m_up(l);
      st[0] = sc_reset[l];
      st[1] = !sc_reset[l];
      st[2] = m_issued[l] && !sc_reset[l];
      st[3] = m_out[l] == BAD_MISSED && !m_busy(l);
      st[4] = m_busy(l);
      st[5] = m_alive[l];
      st[7] = up;
      lnk_status[9*l+:9] = st;
      lnk_bcid[14*l+:14] = {1'b1, m_latch_ok[l], 12'(m_latch_bcid[l])};
      lnk_err_evt[3*l+:3] = '0;
      if (tim_strobe && up) begin
        lnk_err_evt[3*l+2] = m_out[l] == BAD_RX && !m_rx_done[l];
        lnk_err_evt[3*l+0] = scan_phase[l] && offset_bad(l, cfg_offset[l]) &&
            cfg_delay[l] == final_delay(l) && !sc_frame_bad[l];
      end
    end
  end

  // ENGINE WRITES
  always @(posedge clk) begin
    if (rst_n && cal_cfg_wr) begin
      if (cal_cfg_en[0]) cfg_mask[cal_cfg_link[4:0]] <= int'(cal_cfg_mask);
      if (cal_cfg_en[1]) cfg_delay[cal_cfg_link[4:0]] <= int'(cal_cfg_wr_delay);
      if (cal_cfg_en[2]) cfg_offset[cal_cfg_link[4:0]] <= int'(cal_cfg_rd_offset);
      if (cal_cfg_en[3]) cfg_bcid_ofs[cal_cfg_link[4:0]] <= int'(cal_cfg_bcid_ofs);
    end
  end

  // PULSE REQUESTS AND FAILURE WRITES
  longint now = 0;
  int request_count[NL];
  longint request_cycle[NL];  // last pulse request
  longint fail_cycle[NL];  // write that sets MASK
  bit fail_irq[NL];

  always @(posedge clk) begin
    now <= now + 1;
    if (rst_n) begin
      for (int l = 0; l < NL; l++) begin
        if (cal_align_req[l]) begin
          request_count[l] <= request_count[l] + 1;
          request_cycle[l] <= now;
        end
        if (cal_cfg_wr && cal_cfg_en[0] && cal_cfg_mask && int'(cal_cfg_link) == l) begin
          fail_cycle[l] <= now;
          fail_irq[l] <= cal_irq;
        end
      end
    end
  end

  // REFERENCE MODEL
  // Walks the procedure of the specification over the scenario of a link
  // and gives its result, its configuration and the CAL_LAST fields.
  typedef struct {
    int code;
    int mask;
    int delay;
    int offset;
    int bcid_ofs;
    int border;
    int map;
    int age_min;
    int age_old;
    int pulses;  // pulse requests of the run
    int restored;
  } expect_t;

  function automatic expect_t reference(int l, int mode, int retries, int old_bcid_ofs);
    expect_t e;
    int pulse = 0;
    int b0 = 0;
    bit broken = 0;
    int d_final;
    int omin;
    int k_last;
    e.code = 0;
    e.mask = 0;
    e.delay = 0;
    e.offset = 4;
    e.bcid_ofs = old_bcid_ofs;
    e.border = 0;
    e.map = 0;
    e.age_min = 0;
    e.age_old = 0;
    e.pulses = 0;
    e.restored = 0;
    for (int step = 0; step < 16; step++) begin
      bit ok = 0;
      outcome_t last;
      int k = step - 8;
      d_final = final_delay(l);
      omin = offset_min(d_final);
      e.delay = (step < 8) ? step : d_final;
      e.offset = (step < 8) ? 4 : mod(omin - k, 8);
      for (int a = 0; a <= retries; a++) begin
        last = sc_pulse[l][pulse];
        pulse++;
        if (sc_reset[l]) last = BAD_NOUP;
        if (phase_err_req > 0) last = BAD_PHASE;
        if (last == GOOD) begin
          ok = 1;
          break;
        end
      end
      if (!ok) begin
        e.code = (last == BAD_STUCK) ? TIMEOUT : LINK_ERRORS;
        e.mask = 1;
        e.pulses = pulse;
        return e;
      end
      if (step < 8) begin
        int b = mod(bc_load - link_age(l, step, 4), orbit_len);
        if (step == 0) b0 = b;
        else if (e.border == 0 && b != b0) begin
          e.border = step;
          if (b != mod(b0 + 1, orbit_len)) broken = 1;
        end else if (e.border != 0 && b != mod(b0 + 1, orbit_len)) broken = 1;
        if (step == 7 && broken) begin
          e.code = NO_BORDER;
          e.mask = 1;
          e.pulses = pulse;
          return e;
        end
      end else begin
        int age = link_age(l, d_final, e.offset);
        bit bad = offset_bad(l, e.offset);
        bit free_k;
        if (!(bad && sc_frame_bad[l])) e.bcid_ofs = age;
        free_k = !bad && (k == 0 || age == mod(e.age_min + k, orbit_len));
        if (k == 0 && !free_k) begin
          e.code = NO_WINDOW;
          e.mask = 1;
          e.pulses = pulse;
          return e;
        end
        if (k == 0) e.age_min = age;
        if (free_k) begin
          e.map |= 1 << e.offset;
          e.age_old = age;
          k_last = k;
        end
        if (!free_k) break;
      end
    end
    // result
    if (mode == 0) begin
      e.offset = omin;
      e.bcid_ofs = e.age_min;
    end else begin
      int t = mod(trig_age - e.age_min, orbit_len);
      if (t < k_last) begin
        e.offset = mod(omin - t, 8);
        e.bcid_ofs = trig_age;
      end else begin
        e.code = TARGET_OUTSIDE;
        e.mask = 1;
        e.pulses = pulse;
        return e;
      end
    end
    e.pulses = pulse + 1;
    if (sc_pulse[l][pulse] == BAD_STUCK) begin
      e.code = TIMEOUT;
      e.mask = 1;
      return e;
    end
    e.code = DONE;
    e.mask = 0;
    return e;
  endfunction

  // A link admitted at take-up that fails gets its fields from before the
  // run and one more pulse.
  function automatic expect_t with_restore(expect_t e, bit admitted, int mask, int delay, int offset,
                                           int bcid_ofs);
    expect_t r = e;
    if (admitted && e.code != DONE) begin
      r.mask = mask;
      r.delay = delay;
      r.offset = offset;
      r.bcid_ofs = bcid_ofs;
      r.restored = 1;
      r.pulses = e.pulses + 1;
    end
    return r;
  endfunction

  // COVER COUNTS
  int cover_restored[8];
  int cover_not_restored[8];
  int cover_admitted_done = 0;
  int cover_restore_wait_timeout = 0;

  // REGISTER ACCESS
  int errors = 0;
  int checks = 0;

  task automatic bus_write(logic [9:0] addr, logic [31:0] data, logic [3:0] strb, output bit refused);
    @(negedge clk);
    rbus_addr = addr;
    rbus_wdata = data;
    rbus_wmask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    rbus_cal_wr = 1'b1;
    #0.5 refused = rbus_cal_refuse;
    @(negedge clk);
    rbus_cal_wr = 1'b0;
  endtask

  task automatic bus_read(logic [9:0] addr, output logic [31:0] data);
    @(negedge clk);
    rbus_addr = addr;
    #0.5 data = rbus_cal_rdata;
  endtask

  task automatic check(string what, int seen, int expected);
    checks++;
    if (seen != expected) begin
      $display("FAIL %s: seen %0d expected %0d", what, seen, expected);
      errors++;
    end
  endtask

  task automatic expect_write(logic [9:0] addr, logic [31:0] data, bit refused_expected,
                              string what);
    bit refused;
    bus_write(addr, data, 4'hF, refused);
    check({what, " refusal"}, int'(refused), int'(refused_expected));
  endtask

  // SCENARIO SETUP
  task automatic clear_scenarios();
    for (int l = 0; l < NL; l++) begin
      sc_border[l] = 0;
      sc_broken[l] = 0;
      sc_abase[l] = 0;
      sc_window[l] = 8;
      sc_jump[l] = 0;
      sc_frame_bad[l] = 0;
      sc_reset[l] = 0;
      sc_busy_start[l] = 0;
      for (int p = 0; p < MAX_PULSES; p++) sc_pulse[l][p] = GOOD;
      m_pulse[l] = 0;
      m_out[l] = GOOD;
      scan_phase[l] = 0;
      request_count[l] = 0;
      fail_cycle[l] = -1;
      cfg_mask[l] = 0;
      cfg_delay[l] = 0;
      cfg_offset[l] = 4;
      cfg_bcid_ofs[l] = 0;
    end
  endtask

  // The link model tracks the scan from the engine's own step counter, which
  // only steers the stimulus.
  always @(posedge clk) begin
    if (rst_n && u_dut.cal_in_link && u_dut.cal_step_r[3]) scan_phase[u_dut.cal_link_r[4:0]] <= 1'b1;
  end

  // RUN AND CHECK
  int cycles;
  int bound_cycles;

  task automatic run_and_check(logic [NL-1:0] sel, int mode, int retries, int observe);
    logic [31:0] data;
    expect_t e[NL];
    int last_link;
    bit any_fail = 0;
    int n = 0;
    int before_mask[NL], before_delay[NL], before_offset[NL], before_ofs[NL];

    expect_write(A_CFG, {12'd0, 4'(retries), 8'(observe), 7'd0, 1'(mode)}, 0, "CAL_CFG");
    expect_write(A_SEL, 32'(sel), 0, "CAL_SEL");
    for (int l = 0; l < NL; l++) begin
      before_mask[l] = cfg_mask[l];
      before_delay[l] = cfg_delay[l];
      before_offset[l] = cfg_offset[l];
      before_ofs[l] = cfg_bcid_ofs[l];
      request_count[l] = 0;
      if (sel[l]) begin
        bit admitted;
        admitted = cfg_mask[l] == 0 && cfg_bcid_ofs[l] == trig_age;
        e[l] = reference(l, mode, retries, cfg_bcid_ofs[l]);
        if (sc_busy_start[l] > 40) begin
          e[l] = '{code: TIMEOUT, mask: 1, delay: cfg_delay[l], offset: cfg_offset[l],
                   bcid_ofs: cfg_bcid_ofs[l], border: 0, map: 0, age_min: 0, age_old: 0,
                   pulses: 0, restored: 0};
        end
        e[l] = with_restore(e[l], admitted, cfg_mask[l], cfg_delay[l], cfg_offset[l], cfg_bcid_ofs[l]);
        if (e[l].restored != 0) begin
          cover_restored[e[l].code]++;
          if (sc_pulse[l][e[l].pulses-1] == BAD_STUCK) cover_restore_wait_timeout++;
        end else if (e[l].code != DONE) begin
          cover_not_restored[e[l].code]++;
        end else if (admitted) begin
          cover_admitted_done++;
        end
        last_link = l;
        n++;
        if (e[l].code != DONE) any_fail = 1;
      end
    end
    begin
      string codes = "";
      for (int l = 0; l < NL; l++) codes = {codes, sel[l] ? $sformatf(" %0d", e[l].code) : " -"};
      $display("run: mode %0d, retries %0d, orbit %0d, results%s", mode, retries, orbit_len, codes);
    end
    bound_cycles = 11 * (n * (17 * (retries + 1) * (orbit_len + observe + 20) + 17) + 2);

    for (int l = 0; l < NL; l++) if (sc_busy_start[l] > 0) m_left[l] = sc_busy_start[l];
    expect_write(A_CMD, 32'd1, 0, "START");
    bus_read(A_STATUS, data);
    if (n > 0) check("BUSY after START", int'(data[0]), 1);
    if (n > 0) begin
      bus_read(A_RESULT + 10'(last_link), data);
      check("PENDING", int'(data[2:0]), PENDING);
      expect_write(A_CMD, 32'd1, 1, "START while busy");
      expect_write(A_CFG, 32'h0001_0100, 1, "CAL_CFG while busy");
      expect_write(A_SEL, 32'hFFFF_FFFF, 1, "CAL_SEL while busy");
    end

    cycles = 0;
    do begin
      bus_read(A_STATUS, data);
      cycles++;
    end while (data[0] && cycles < bound_cycles + 100);
    check("BUSY within bound", int'(cycles <= bound_cycles), 1);
    $display("run: busy %0d of %0d cycles", cycles, bound_cycles);

    bus_read(A_STICKY, data);
    check("DONE", int'(data[0]), 1);
    check("FAILED", int'(data[1]), int'(any_fail));
    check("irq", int'(cal_irq), 1);
    for (int l = 0; l < NL; l++) begin
      bus_read(A_RESULT + 10'(l), data);
      if (sel[l]) begin
        check($sformatf("link %0d result", l), int'(data[2:0]), e[l].code);
        check($sformatf("link %0d MASK", l), cfg_mask[l], e[l].mask);
        check($sformatf("link %0d WR_DELAY", l), cfg_delay[l], e[l].delay);
        check($sformatf("link %0d RD_OFFSET", l), cfg_offset[l], e[l].offset);
        check($sformatf("link %0d BCID_OFS", l), cfg_bcid_ofs[l], e[l].bcid_ofs);
        check($sformatf("link %0d pulse requests", l), request_count[l], e[l].pulses);
      end else begin
        check($sformatf("link %0d untouched", l),
              int'(cfg_mask[l] == before_mask[l] && cfg_delay[l] == before_delay[l] &&
                   cfg_offset[l] == before_offset[l] && cfg_bcid_ofs[l] == before_ofs[l]), 1);
      end
    end
    if (n > 0) begin
      bus_read(A_LAST, data);
      check("CAL_LAST link", int'(data[6:0]), last_link);
      check("CAL_LAST result", int'(data[10:8]), e[last_link].code);
      check("CAL_LAST border", int'(data[14:12]), e[last_link].border);
      check("CAL_LAST map", int'(data[23:16]), e[last_link].map);
      check("CAL_LAST RESTORED", int'(data[24]), e[last_link].restored);
      bus_read(A_AGES, data);
      check("CAL_AGES min", int'(data[11:0]), e[last_link].map != 0 ? e[last_link].age_min : 0);
      check("CAL_AGES old", int'(data[27:16]), e[last_link].map != 0 ? e[last_link].age_old : 0);
      bus_read(A_STATUS, data);
      check("CAL_STATUS link", int'(data[14:8]), last_link);
    end
    expect_write(A_STICKY, 32'd3, 0, "CAL_STICKY clear");
    bus_read(A_STICKY, data);
    check("sticky cleared", int'(data[1:0]), 0);
    for (int l = 0; l < NL; l++) begin
      m_pulse[l] = 0;
      scan_phase[l] = 0;
    end
  endtask

  // Links of the mixed run: one scenario per link.
  task automatic mixed_scenarios(int seed_base);
    clear_scenarios();
    for (int l = 0; l < NL; l++) begin
      sc_border[l] = mod(l * 3 + seed_base, 8);
      sc_abase[l] = mod(l * 5 + seed_base, orbit_len);
      sc_window[l] = 3 + mod(l, 6);
      sc_frame_bad[l] = l[0];
    end
    sc_broken[1] = 5;  // NO_BORDER
    sc_window[2] = 0;  // NO_WINDOW
    sc_reset[3] = 1;  // LINK_ERRORS
    sc_pulse[4][2] = BAD_RX;  // one retry, then DONE
    sc_pulse[5][0] = BAD_FOK;
    sc_pulse[5][1] = BAD_FOK;
    sc_pulse[5][2] = BAD_FOK;  // three invalid samples: LINK_ERRORS with one retry
    sc_pulse[6][9] = BAD_STUCK;
    sc_pulse[6][10] = BAD_STUCK;  // busy timeout twice in the scan: TIMEOUT
    sc_pulse[7][1] = BAD_MISSED;
    sc_pulse[8][3] = BAD_DOWN;
    sc_pulse[9][4] = BAD_NOUP;
    sc_pulse[10][0] = BAD_STUCK;  // one timeout, then DONE
    sc_jump[11] = 2;  // window ends on a wrong age
    sc_window[12] = 8;  // all offsets error-free
    sc_border[13] = 0;  // BCID never changes
    sc_border[14] = 4;  // delay 0, o_min 6
    sc_abase[15] = orbit_len - 1;  // ages and BCIDs wrap
    sc_border[15] = 7;
    sc_abase[16] = 0;
    sc_border[16] = 1;
  endtask

  // SCANS ACROSS THE WRAP OF THE AGE
  // One link per run, so that CAL_LAST and CAL_AGES show every scan. A scan has crossed the
  // wrap when its oldest error-free age lies below its minimum age.
  int wrap_crossed = 0;

  task automatic wrap_case(int link, int mode, int target, int abase, int window, int jump,
                           int border);
    logic [NL-1:0] sel;
    expect_t e;
    clear_scenarios();
    trig_age = target;
    sc_abase[link] = abase;
    sc_window[link] = window;
    sc_jump[link] = jump;
    sc_border[link] = border;
    e = reference(link, mode, 1, cfg_bcid_ofs[link]);
    $display("wrap: link %0d mode %0d TRIG_AGE %0d, ages from %0d, window %0d: result %0d, ages %0d..%0d",
             link, mode, target, abase, window, e.code, e.age_min, e.age_old);
    if (e.map != 0 && e.age_old < e.age_min) wrap_crossed++;
    sel = '0;
    sel[link] = 1'b1;
    run_and_check(sel, mode, 1, 2);
  endtask

  // RESTORE SCENARIOS
  // Every link starts admitted at TRIG_AGE 3 with fields of its own, except
  // links 6 and 7, which are left out of the trigger before the run.
  task automatic restore_scenarios();
    expect_t e;
    clear_scenarios();
    trig_age = 3;
    for (int l = 0; l < NL; l++) begin
      sc_abase[l] = 1;
      sc_window[l] = 8;
      cfg_mask[l] = 0;
      cfg_delay[l] = mod(l + 2, 8);
      cfg_offset[l] = mod(l + 5, 8);
      cfg_bcid_ofs[l] = trig_age;
    end
    sc_abase[0] = 3;  // TARGET_OUTSIDE at the old edge
    sc_window[0] = 1;
    sc_window[1] = 0;  // NO_WINDOW
    sc_reset[2] = 1;  // LINK_ERRORS
    sc_pulse[3][9] = BAD_STUCK;  // TIMEOUT in the scan
    sc_pulse[3][10] = BAD_STUCK;
    sc_broken[4] = 5;  // NO_BORDER
    sc_abase[6] = 3;  // TARGET_OUTSIDE, masked before the run
    sc_window[6] = 1;
    cfg_mask[6] = 1;
    sc_window[7] = 0;  // NO_WINDOW, another age before the run
    cfg_bcid_ofs[7] = 5;
    sc_abase[8] = 3;  // TARGET_OUTSIDE, the restore pulse stays busy
    sc_window[8] = 1;
    e = reference(8, 1, 1, cfg_bcid_ofs[8]);
    sc_pulse[8][e.pulses] = BAD_STUCK;
  endtask

  task automatic restore_one(int link);
    logic [NL-1:0] sel;
    restore_scenarios();
    if (link == 9) sc_busy_start[9] = 60;  // TIMEOUT before the first step
    sel = '0;
    sel[link] = 1'b1;
    run_and_check(sel, 1, 1, 2);
  endtask

  initial begin
    logic [31:0] data;
    bit refused;
    logic [NL-1:0] sel;

    clear_scenarios();
    phase_err_req = 0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // reset values
    bus_read(A_CFG, data);
    check("CAL_CFG reset", int'(data), 32'h0003_1000);
    bus_read(A_STATUS, data);
    check("CAL_STATUS reset", int'(data), 0);
    expect_write(A_CFG, 32'h0000_0001, 1, "OBSERVE 0");
    bus_read(A_CFG, data);
    check("CAL_CFG kept", int'(data), 32'h0003_1000);
    bus_write(A_CFG, 32'h0000_0000, 4'h1, refused);  // MODE byte only, OBSERVE kept
    check("byte write refusal", int'(refused), 0);

    // empty run
    run_and_check('0, 0, 1, 2);

    // mode 0, short orbit with wrap, retries 1
    orbit_len = 16;
    bc_load = 3;
    mixed_scenarios(1);
    sel = {NL{1'b1}};
    sel[17] = 1'b0;
    sel[20] = 1'b0;
    run_and_check(sel, 0, 1, 2);

    // target mode: inside and outside the window
    orbit_len = 20;
    bc_load = 0;
    mixed_scenarios(4);
    trig_age = 1;
    for (int l = 0; l < NL; l++) sc_abase[l] = mod(1 - mod(l, 6), orbit_len);
    sc_abase[18] = 5;  // target below the window
    sc_window[20] = 1;  // no offset after the target
    sel = '0;
    for (int l = 12; l < NL; l++) sel[l] = 1'b1;
    run_and_check(sel, 1, 0, 1);

    // retries exhausted by a BCR phase error
    mixed_scenarios(2);
    sel = '0;
    sel[0] = 1'b1;
    sel[NL-1] = 1'b1;
    phase_err_req = 1;
    run_and_check(sel, 0, 2, 1);
    phase_err_req = 0;

    // no BCR: every selected link times out
    mixed_scenarios(3);
    bcr_on = 1'b0;
    sel = '0;
    sel[2] = 1'b1;
    sel[5] = 1'b1;
    for (int l = 0; l < NL; l++) for (int p = 0; p < MAX_PULSES; p++) sc_pulse[l][p] = BAD_STUCK;
    run_and_check(sel, 0, 1, 1);
    bcr_on = 1'b1;

    // pulses in flight at START: one outlasts the wait, one ends inside it
    mixed_scenarios(6);
    sc_busy_start[3] = 60;
    sc_busy_start[5] = 30;
    sel = '0;
    sel[3] = 1'b1;
    sel[5] = 1'b1;
    run_and_check(sel, 0, 1, 1);
    check("no write or pulse under an earlier pulse", early_errors, 0);

    // scans across the wrap of the age, with BC_LOAD 11 so that the latched BCIDs wrap too
    orbit_len = 16;
    bc_load = 11;
    wrap_case(0, 0, 0, 15, 8, 0, 0);  // age 0 on the first step after o_min
    wrap_case(1, 0, 0, 13, 3, 0, 5);  // window ends on ORBIT_LEN - 1
    wrap_case(2, 0, 0, 13, 4, 0, 0);  // window ends on age 0
    wrap_case(3, 0, 0, 15, 8, 1, 5);  // age 2 after ORBIT_LEN - 1 ends the scan
    wrap_case(4, 0, 0, 14, 6, 3, 0);  // wrong age after the wrap ends the scan
    wrap_case(NB, 0, 0, 12, 8, 0, 5);
    wrap_case(NB + 1, 0, 0, 15, 2, 0, 0);
    wrap_case(NB + 7, 0, 0, 11, 6, 0, 5);  // write-side BCID wraps from 15 to 0 at the border
    wrap_case(5, 1, 1, 15, 8, 0, 0);  // target after the wrap
    wrap_case(6, 1, 1, 15, 3, 0, 5);  // target on the oldest error-free offset: TARGET_OUTSIDE
    wrap_case(7, 1, 1, 13, 4, 0, 0);  // target past the window: TARGET_OUTSIDE
    wrap_case(NB + 2, 1, 1, 2, 8, 0, 5);  // target one crossing younger: TARGET_OUTSIDE
    wrap_case(NB + 3, 1, 1, 14, 6, 0, 0);
    wrap_case(NB + 4, 1, 1, 10, 8, 0, 5);  // target on the oldest error-free offset: TARGET_OUTSIDE
    wrap_case(NB + 5, 1, 15, 13, 6, 0, 0);  // target before the wrap
    wrap_case(NB + 6, 1, 15, 15, 2, 0, 5);  // target on o_min, window ends on age 0
    wrap_case(NL - 1, 1, 15, 14, 2, 0, 0);  // target on the oldest error-free offset: TARGET_OUTSIDE
    check("scans across the age wrap", wrap_crossed, 13);

    // final pulse stays busy after a full scan
    // With every offset error-free the link has 16 valid steps, so pulse 16 is
    // the final pulse. Link 9 is followed by link 10, and link 12 ends the run.
    orbit_len = 16;
    bc_load = 5;
    clear_scenarios();
    sc_border[9] = 3;
    sc_abase[9] = 2;
    sc_border[10] = 6;
    sc_abase[10] = 9;
    sc_window[10] = 4;
    sc_frame_bad[10] = 1;
    sc_abase[12] = 15;
    sc_pulse[9][16] = BAD_STUCK;
    sc_pulse[12][16] = BAD_STUCK;
    sel = '0;
    sel[9] = 1'b1;
    sel[10] = 1'b1;
    sel[12] = 1'b1;
    run_and_check(sel, 0, 1, 2);
    for (int l = 9; l <= 12; l += 3) begin
      longint wait_cycles;
      wait_cycles = fail_cycle[l] - request_cycle[l];
      $display("final pulse: link %0d, %0d requests, MASK set %0d cycles after the last", l,
               request_count[l], wait_cycles);
      check($sformatf("link %0d pulses with one final pulse", l), request_count[l], 17);
      check($sformatf("link %0d final wait of 16 crossings", l),
            int'(wait_cycles >= 16 * 11 && wait_cycles <= 17 * 11), 1);
    end
    check("no sticky flag while link 10 is left", int'(fail_irq[9]), 0);
    check("no link active after the run", int'(cal_active), 0);

    // restore of admitted links: one run over links 0 to 8, then each alone
    orbit_len = 16;
    bc_load = 0;
    restore_scenarios();
    run_and_check(NL'('h1FF), 1, 1, 2);
    for (int l = 0; l <= 9; l++) restore_one(l);
    check("no write or pulse under an earlier pulse", early_errors, 0);

    // COVER POINTS
    begin
      string names[8] = '{"", "", "no_border", "no_window", "target_outside", "link_errors",
                          "timeout", ""};
      for (int code = NO_BORDER; code <= TIMEOUT; code++) begin
        $display("cover: restored_%s %0d", names[code], cover_restored[code]);
        check($sformatf("cover restored_%s", names[code]), int'(cover_restored[code] > 0), 1);
      end
      $display("cover: failed_not_admitted %0d",
               cover_not_restored[TARGET_OUTSIDE] + cover_not_restored[NO_WINDOW]);
      check("cover failed_not_admitted", int'(cover_not_restored[TARGET_OUTSIDE] > 0 &&
                                             cover_not_restored[NO_WINDOW] > 0), 1);
      $display("cover: done_admitted %0d", cover_admitted_done);
      check("cover done_admitted", int'(cover_admitted_done > 0), 1);
      $display("cover: restore_wait_timeout %0d", cover_restore_wait_timeout);
      check("cover restore_wait_timeout", int'(cover_restore_wait_timeout > 0), 1);
    end

    // reset in mid-run, then an access in the first cycle after it
    mixed_scenarios(5);
    expect_write(A_SEL, 32'h0000_00FF, 0, "CAL_SEL");
    expect_write(A_CMD, 32'd1, 0, "START");
    repeat (3000) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    rbus_addr = A_CFG;
    rbus_wdata = 32'h0002_0201;
    rbus_wmask = '1;
    rbus_cal_wr = 1'b1;
    #0.5 check("CAL_CFG write right after reset", int'(rbus_cal_refuse), 0);
    @(negedge clk);
    rbus_cal_wr = 1'b0;
    rbus_addr = A_STATUS;
    #0.5 check("STATUS after reset", int'(rbus_cal_rdata), 0);
    bus_read(A_CFG, data);
    check("CAL_CFG after reset", int'(data), 32'h0002_0201);
    bus_read(A_RESULT, data);
    check("RESULT after reset", int'(data), NONE);
    check("no link active", int'(cal_active), 0);

    if (errors == 0) $display("PASS: test-calib (%0d checks)", checks);
    else $fatal(1, "FAIL: test-calib %0d errors", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    #20_000_000;
    $fatal(1, "FAIL: test-calib watchdog");
  end

endmodule
