// Unit testbench of smp_timing against a cycle model written from the timing rules.
`timescale 1ps / 1fs
module tb_smp_timing #(
    parameter int NUM_BARREL = 8,
    parameter int NUM_ENDCAP = 16
);

  localparam int NL = NUM_BARREL + NUM_ENDCAP;
  localparam longint XING = 11;
  localparam longint PULSE_CYCLES = 4;
  localparam longint BUSY_CYCLES = 4 * XING;
  localparam realtime HALF_PERIOD = 1136.5;  // 440 MHz
  localparam realtime RELEASE_AT = 50;  // synchronized reset leaves just after an edge
  localparam realtime DRIVE_AT = 300;
  localparam realtime CHECK_AT = 2000;
  localparam longint MAX_CYCLES = 600000;
  localparam longint ORBIT_SHORT = 16;
  localparam longint ORBIT_DEFAULT = 3564;

  // DUT
  logic clk_sys;
  logic rst_sys_n = 1'b0;
  logic ttc_bcr = 1'b0;
  logic ttc_ecr = 1'b0;
  logic ttc_l1a = 1'b0;
  logic [3:0] cfg_phase_adj = 4'd0;
  logic [11:0] cfg_orbit_len = 12'(ORBIT_DEFAULT);
  logic [11:0] cfg_bc_load = 12'd0;
  logic [NL-1:0] tim_align_req = '0;
  logic tim_run;
  logic [3:0] tim_phase;
  logic tim_strobe;
  logic tim_last;
  logic [11:0] tim_bc;
  logic tim_bcr_xing;
  logic tim_tick;
  logic tim_status_valid;
  logic [NL-1:0] tim_align_pulse;
  logic [NL-1:0] tim_align_start;
  logic [NL-1:0] tim_align_pend;
  logic tim_bcr_phase_err;
  logic tim_bcr_orbit_err;
  logic tim_ecr;
  logic tim_l1a;

  initial begin
    clk_sys = 1'b0;
    forever #(HALF_PERIOD) clk_sys = ~clk_sys;
  end

  smp_timing #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP)
  ) u_dut (
      .clk_sys          (clk_sys),
      .rst_sys_n        (rst_sys_n),
      .ttc_bcr          (ttc_bcr),
      .ttc_ecr          (ttc_ecr),
      .ttc_l1a          (ttc_l1a),
      .cfg_phase_adj    (cfg_phase_adj),
      .cfg_orbit_len    (cfg_orbit_len),
      .cfg_bc_load      (cfg_bc_load),
      .tim_align_req    (tim_align_req),
      .tim_run          (tim_run),
      .tim_phase        (tim_phase),
      .tim_strobe       (tim_strobe),
      .tim_last         (tim_last),
      .tim_bc           (tim_bc),
      .tim_bcr_xing     (tim_bcr_xing),
      .tim_tick       (tim_tick),
      .tim_status_valid(tim_status_valid),
      .tim_align_pulse  (tim_align_pulse),
      .tim_align_start  (tim_align_start),
      .tim_align_pend   (tim_align_pend),
      .tim_bcr_phase_err(tim_bcr_phase_err),
      .tim_bcr_orbit_err(tim_bcr_orbit_err),
      .tim_ecr          (tim_ecr),
      .tim_l1a          (tim_l1a)
  );

  bind smp_timing smp_timing_chk #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP)
  ) u_chk (
      .clk_sys          (clk_sys),
      .rst_sys_n        (rst_sys_n),
      .ttc_bcr          (ttc_bcr),
      .ttc_ecr          (ttc_ecr),
      .ttc_l1a          (ttc_l1a),
      .cfg_phase_adj    (cfg_phase_adj),
      .tim_align_req    (tim_align_req),
      .tim_run          (tim_run),
      .tim_phase        (tim_phase),
      .tim_strobe       (tim_strobe),
      .tim_last         (tim_last),
      .tim_bc           (tim_bc),
      .tim_bcr_xing     (tim_bcr_xing),
      .tim_tick       (tim_tick),
      .tim_status_valid(tim_status_valid),
      .tim_align_pulse  (tim_align_pulse),
      .tim_align_start  (tim_align_start),
      .tim_align_pend   (tim_align_pend),
      .tim_bcr_phase_err(tim_bcr_phase_err),
      .tim_bcr_orbit_err(tim_bcr_orbit_err),
      .tim_ecr          (tim_ecr),
      .tim_l1a          (tim_l1a)
  );

  // FAILURE AND WATCHDOG
  longint cyc = 0;
  int errors = 0;

  task automatic fail(input string reason);
    $display("FAIL: smp_timing %s", reason);
    $fatal(1);
  endtask

  task automatic mismatch(input string what, input string got, input string exp);
    errors++;
    if (errors <= 10) $display("cycle %0d: %s is %s, expected %s", cyc, what, got, exp);
    if (errors >= 50) fail("too many mismatches");
  endtask

  `define CHECK(name, got, exp) \
    if ((got) !== (exp)) mismatch(name, $sformatf("%0d", got), $sformatf("%0d", exp));

  always @(posedge clk_sys) if (cyc > MAX_CYCLES) fail("watchdog");

  // CYCLE MODEL
  // Everything below follows the timing rules of the specification with cycle
  // numbers counted from the start of the test, not the unit's own counters.
  bit m_started;
  longint m_bcr_cycle;  // cycle of the first BCR
  longint m_first_strobe;
  longint m_expect_phase;
  longint m_orbit;
  longint m_load;
  longint m_load_xing;  // crossing that last started with BC_LOAD
  longint m_next_load_xing;  // crossing that will start with BC_LOAD, -1 when none
  bit m_phase_err_due;
  bit m_orbit_err_due;
  bit m_ecr_due;
  bit m_l1a_due;
  longint m_first_req[NL];  // oldest request not served yet, -1 when none
  longint m_issue[NL];  // first cycle of the last pulse, -1 when none

  // Expected values of the current cycle
  bit e_run;
  longint e_phase;
  longint e_xing;  // -1 between the first BCR and the first strobe
  longint e_bc;
  bit e_xing_bcr;
  bit e_tick;
  logic [NL-1:0] e_pulse;
  logic [NL-1:0] e_start;
  logic [NL-1:0] e_busy;

  function automatic longint rnd(longint low, longint high);
    return low + longint'($urandom_range(32'(high - low)));
  endfunction

  function automatic longint floor_div(longint a, longint b);
    return (a >= 0) ? a / b : -((-a + b - 1) / b);
  endfunction

  function automatic longint mod(longint a, longint b);
    return a - b * floor_div(a, b);
  endfunction

  task automatic model_reset();
    m_started = 1'b0;
    m_next_load_xing = -1;
    m_load_xing = 0;
    m_phase_err_due = 1'b0;
    m_orbit_err_due = 1'b0;
    m_ecr_due = 1'b0;
    m_l1a_due = 1'b0;
    for (int l = 0; l < NL; l++) begin
      m_first_req[l] = -1;
      m_issue[l] = -1;
    end
  endtask

  // Bunch counter of the crossing of cycle c, assuming no further BCR.
  function automatic longint model_bc(longint c);
    longint xing = floor_div(c - m_first_strobe, XING);
    longint since_load;
    if (xing < 0) return m_load;
    since_load = xing - ((m_next_load_xing >= 0 && xing >= m_next_load_xing) ? m_next_load_xing
                                                                               : m_load_xing);
    return mod(m_load + since_load, m_orbit);
  endfunction

  function automatic longint model_phase(longint c);
    return mod(c - m_first_strobe, XING);
  endfunction

  task automatic model_eval(longint c);
    e_run   = m_started && c > m_bcr_cycle;
    e_phase = e_run ? model_phase(c) : 0;
    e_xing  = e_run ? floor_div(c - m_first_strobe, XING) : -1;
    if (e_run && e_phase == 0 && e_xing >= 0 && (e_xing == 0 || e_xing == m_next_load_xing)) begin
      m_load_xing = e_xing;
      m_next_load_xing = -1;
    end
    e_bc = e_run ? model_bc(c) : 0;
    e_xing_bcr = e_run && e_xing >= 0 && e_xing == m_load_xing;
    e_tick = e_run && e_phase == 0 && e_xing >= 0 && mod(e_xing, 2) == 1;
    for (int l = 0; l < NL; l++) begin
      bit pending = m_first_req[l] >= 0 && m_first_req[l] <= c - 1;
      e_start[l] = e_run && e_phase == XING - 1 && pending;
      e_pulse[l] = m_issue[l] >= 0 && c >= m_issue[l] && c < m_issue[l] + PULSE_CYCLES;
      e_busy[l]  = pending;
    end
  endtask

  task automatic model_update(longint c, bit bcr, bit ecr, bit l1a, logic [NL-1:0] req);
    m_phase_err_due = 1'b0;
    m_orbit_err_due = 1'b0;
    if (bcr && !m_started) begin
      m_started = 1'b1;
      m_bcr_cycle = c;
      m_first_strobe = c + 1 + longint'(cfg_phase_adj);
      m_expect_phase = XING - 1 - longint'(cfg_phase_adj);
      m_next_load_xing = 0;
    end else if (bcr) begin
      m_phase_err_due  = e_phase != m_expect_phase;
      m_orbit_err_due  = mod(e_bc + 1, m_orbit) != m_load;
      m_next_load_xing = e_xing + 1;
    end
    m_ecr_due = ecr;
    m_l1a_due = l1a;
    for (int l = 0; l < NL; l++) begin
      if (e_start[l]) begin
        m_issue[l] = c + 1;
        m_first_req[l] = req[l] ? c : -1;
      end else if (req[l] && m_first_req[l] < 0) begin
        m_first_req[l] = c;
      end
    end
  endtask

  // Cycles out of reset, counting the cycle of the release, which has no edge
  // after it yet.
  int m_out_of_reset = 0;

  task automatic check_outputs(bit in_reset);
    if (in_reset) begin
      m_out_of_reset = 0;
      if ({tim_run, tim_phase, tim_strobe, tim_last, tim_bc, tim_bcr_xing, tim_tick, tim_status_valid,
           tim_bcr_phase_err, tim_bcr_orbit_err, tim_ecr, tim_l1a} != '0)
        mismatch("scalar outputs in reset", "active", "zero");
      if (tim_align_pulse != '0 || tim_align_start != '0 || tim_align_pend != '0)
        mismatch("link outputs in reset", "active", "zero");
      return;
    end
    m_out_of_reset++;
    `CHECK("tim_status_valid", tim_status_valid, m_out_of_reset >= 3)
    `CHECK("tim_run", tim_run, e_run)
    `CHECK("tim_phase", tim_phase, 4'(e_phase))
    `CHECK("tim_strobe", tim_strobe, e_run && e_phase == 0)
    `CHECK("tim_last", tim_last, e_run && e_phase == XING - 1)
    if (e_run) `CHECK("tim_bc", tim_bc, 12'(e_bc))
    `CHECK("tim_bcr_xing", tim_bcr_xing, e_xing_bcr)
    `CHECK("tim_tick", tim_tick, e_tick)
    `CHECK("tim_bcr_phase_err", tim_bcr_phase_err, m_phase_err_due)
    `CHECK("tim_bcr_orbit_err", tim_bcr_orbit_err, m_orbit_err_due)
    `CHECK("tim_ecr", tim_ecr, m_ecr_due)
    `CHECK("tim_l1a", tim_l1a, m_l1a_due)
    for (int l = 0; l < NL; l++) begin
      `CHECK($sformatf("tim_align_pulse[%0d]", l), tim_align_pulse[l], e_pulse[l])
      `CHECK($sformatf("tim_align_start[%0d]", l), tim_align_start[l], e_start[l])
      `CHECK($sformatf("tim_align_pend[%0d]", l), tim_align_pend[l], e_busy[l])
    end
  endtask

  // STIMULUS
  // Scenario code stages the inputs of the next cycle and waits with cycle().
  // One bench process drives the staged inputs between edges, checks the
  // outputs before the next edge and updates the model.
  bit s_bcr;
  bit s_ecr;
  bit s_l1a;
  logic [NL-1:0] s_req;
  realtime s_reset_at;  // assert reset this far into the cycle, 0 for none
  longint s_reset_hold;
  longint reset_hold;

  // Background traffic
  bit t_on;
  bit t_bcr;  // in-time BCRs, one per orbit
  longint t_req_per_mille;
  longint t_bad_bcr_per_mille;

  // Coverage counts
  int n_strobe;
  int n_pulse;
  int n_busy_fall;
  int n_phase_err;
  int n_orbit_err;
  int n_tick;
  int n_wrap;
  int n_ecr;
  int n_l1a;
  int n_first_cycle_bcr;
  int n_first_cycle_req;
  int n_stopped_req;
  logic [NL-1:0] prev_busy;
  logic [11:0] prev_bc;

  initial forever bench_cycle();

  task automatic cycle();
    @(posedge clk_sys);
    #(CHECK_AT + 10);
  endtask

  task automatic bench_cycle();
    bit in_reset;
    @(posedge clk_sys);
    cyc++;
    #(RELEASE_AT);
    if (!rst_sys_n) begin
      if (reset_hold > 0) reset_hold--;
      else rst_sys_n = 1'b1;
    end
    in_reset = !rst_sys_n;

    // Background traffic
    if (t_on && !in_reset) begin
      if (rnd(0, 15) == 0) s_ecr = 1'b1;
      if (rnd(0, 15) == 0) s_l1a = 1'b1;
      for (int l = 0; l < NL; l++) if (rnd(0, 999) < t_req_per_mille) s_req[l] = 1'b1;
      if (m_started && cyc > m_bcr_cycle && t_bcr && model_phase(
              cyc
          ) == m_expect_phase && mod(
              model_bc(cyc) + 1, m_orbit
          ) == m_load)
        s_bcr = 1'b1;
      if (m_started && rnd(0, 999) < t_bad_bcr_per_mille) s_bcr = 1'b1;
    end

    #(DRIVE_AT - RELEASE_AT);
    ttc_bcr = s_bcr;
    ttc_ecr = s_ecr;
    ttc_l1a = s_l1a;
    tim_align_req = s_req;
    if (s_reset_at > 0) begin
      #(s_reset_at - DRIVE_AT);
      rst_sys_n  = 1'b0;
      reset_hold = s_reset_hold;
      in_reset   = 1'b1;
      #(CHECK_AT - s_reset_at);
    end else begin
      #(CHECK_AT - DRIVE_AT);
    end

    if (in_reset) begin
      check_outputs(1'b1);
      model_reset();
    end else begin
      model_eval(cyc);
      check_outputs(1'b0);
      count_events();
      model_update(cyc, s_bcr, s_ecr, s_l1a, s_req);
    end
    prev_busy = tim_align_pend;
    prev_bc = tim_bc;

    s_bcr = 1'b0;
    s_ecr = 1'b0;
    s_l1a = 1'b0;
    s_req = '0;
    s_reset_at = 0;
  endtask

  task automatic count_events();
    if (tim_strobe) n_strobe++;
    if (tim_tick) n_tick++;
    if (tim_bcr_phase_err) n_phase_err++;
    if (tim_bcr_orbit_err) n_orbit_err++;
    if (tim_ecr) n_ecr++;
    if (tim_l1a) n_l1a++;
    if (tim_strobe && tim_bc == 12'd0 && prev_bc == 12'(m_orbit - 1)) n_wrap++;
    for (int l = 0; l < NL; l++) begin
      if (tim_align_start[l]) n_pulse++;
      if (prev_busy[l] && !tim_align_pend[l]) n_busy_fall++;
    end
  endtask

  task automatic idle(longint n);
    for (longint k = 0; k < n; k++) cycle();
  endtask

  function automatic logic [NL-1:0] one_link();
    return NL'(1) << rnd(0, longint'(NL) - 1);
  endfunction

  // Asynchronous reset in mid-cycle, held for some cycles, then released
  // just after an edge, as the reset synchronizer does.
  task automatic reset_unit(longint hold);
    s_reset_at   = DRIVE_AT + 100 + realtime'(rnd(0, 1500));
    s_reset_hold = hold;
    cycle();
    while (!rst_sys_n || reset_hold > 0) cycle();
  endtask

  // Wait for the cycle before the given phase, so the next cycle() call
  // drives its inputs in that phase.
  task automatic wait_phase(longint phase);
    while (!(m_started && model_phase(cyc + 1) == phase)) cycle();
  endtask

  // Start the unit with a BCR and check the first strobe, counted directly.
  task automatic start_unit(longint phase_adj, longint orbit, longint load);
    longint bcr_at;
    cfg_phase_adj = 4'(phase_adj);
    cfg_orbit_len = 12'(orbit);
    cfg_bc_load = 12'(load);
    m_orbit = orbit;
    m_load = load;
    s_bcr = 1'b1;
    cycle();
    bcr_at = cyc;
    for (longint k = 1; k <= phase_adj + 1; k++) begin
      cycle();
      if (!tim_run) fail($sformatf("not running %0d cycles after the first BCR", k));
      if (tim_strobe !== (k == phase_adj + 1))
        fail($sformatf(
             "PHASE_ADJ %0d: strobe %0b %0d cycles after the BCR", phase_adj, tim_strobe, k));
    end
    if (tim_bc !== 12'(load)) fail($sformatf("first crossing has bc %0d, not %0d", tim_bc, load));
    if (!tim_bcr_xing) fail("first crossing is not the BCR crossing");
    if (cyc != bcr_at + 1 + phase_adj) fail("first strobe cycle");
  endtask

  // SCENARIOS
  task automatic sc_phase_sweep();
    for (longint pa = 0; pa <= 10; pa++) begin
      reset_unit(rnd(1, 4));
      cfg_orbit_len = 12'(ORBIT_SHORT);
      idle(rnd(0, 15));
      // requests while stopped wait for the start
      for (int k = 0; k < 3; k++) begin
        s_req |= one_link();
        cycle();
        n_stopped_req++;
      end
      idle(30);
      if (tim_align_pulse != '0 || tim_align_start != '0) fail("pulse while stopped");
      start_unit(pa, ORBIT_SHORT, rnd(0, ORBIT_SHORT - 1));
      t_on = 1'b1;
      t_bcr = 1'b1;
      t_req_per_mille = 8;
      t_bad_bcr_per_mille = 0;
      idle(XING * ORBIT_SHORT * 3);
      t_on = 1'b0;
      idle(BUSY_CYCLES + XING);
    end
  endtask

  task automatic sc_bcr_checks();
    longint pa = rnd(0, 10);
    longint load = rnd(0, ORBIT_SHORT - 1);
    longint bad_phase;
    int base_phase;
    int base_orbit;
    reset_unit(2);
    start_unit(pa, ORBIT_SHORT, load);
    t_on = 1'b1;
    t_bcr = 1'b1;
    t_req_per_mille = 0;
    t_bad_bcr_per_mille = 0;
    for (int k = 0; k < 20; k++) begin
      // wrong phase, right orbit
      base_phase = n_phase_err;
      base_orbit = n_orbit_err;
      bad_phase  = (m_expect_phase + rnd(1, XING - 1)) % XING;
      while (!(mod(
          model_bc(cyc + 1) + 1, m_orbit
      ) == m_load && model_phase(
          cyc + 1
      ) == bad_phase))
      cycle();
      t_bcr = 1'b0;
      s_bcr = 1'b1;
      idle(2);
      if (n_phase_err != base_phase + 1 || n_orbit_err != base_orbit)
        fail("BCR at the wrong phase not flagged as a phase error only");
      // right phase, wrong orbit
      idle(XING * rnd(1, 3));
      while (!(model_phase(
          cyc + 1
      ) == m_expect_phase && mod(
          model_bc(cyc + 1) + 1, m_orbit
      ) != m_load))
      cycle();
      s_bcr = 1'b1;
      idle(2);
      if (n_phase_err != base_phase + 1 || n_orbit_err != base_orbit + 1)
        fail("BCR in the wrong crossing not flagged as an orbit error only");
      t_bcr = 1'b1;
      idle(XING * ORBIT_SHORT * 2);
    end

    // BCR between the first BCR and the first strobe
    reset_unit(1);
    cfg_phase_adj = 4'd7;
    cfg_orbit_len = 12'(ORBIT_SHORT);
    cfg_bc_load = 12'd3;
    m_orbit = ORBIT_SHORT;
    m_load = 3;
    s_bcr = 1'b1;
    cycle();
    idle(3);
    s_bcr = 1'b1;
    idle(XING * 3);
    t_on = 1'b0;
  endtask

  task automatic sc_default_orbit();
    reset_unit(3);
    start_unit(rnd(0, 10), ORBIT_DEFAULT, ORBIT_DEFAULT - 5);
    t_on = 1'b1;
    t_bcr = 1'b1;
    t_req_per_mille = 1;
    t_bad_bcr_per_mille = 0;
    idle(XING * (ORBIT_DEFAULT + 10));
    t_on = 1'b0;
  endtask

  task automatic sc_align();
    logic [NL-1:0] link;
    reset_unit(2);
    start_unit(rnd(0, 10), ORBIT_SHORT, 0);
    t_on = 1'b1;
    t_bcr = 1'b1;
    t_req_per_mille = 0;
    t_bad_bcr_per_mille = 0;
    // a request in every phase
    for (longint phase = 0; phase < XING; phase++) begin
      link = one_link();
      wait_phase(phase);
      s_req |= link;
      idle(BUSY_CYCLES + 2 * XING);
    end
    // requests while busy, in cycle 10 while pending, and on all links at once
    for (int k = 0; k < 8; k++) begin
      link = one_link();
      s_req |= link;
      idle(rnd(XING, 3 * XING));
      s_req |= link;
      wait_phase(XING - 1);
      s_req |= link;
      cycle();
      s_req |= link;
      idle(BUSY_CYCLES * 2);
    end
    s_req = '1;
    idle(BUSY_CYCLES + 2 * XING);
    t_on = 1'b0;
  endtask

  task automatic sc_reset_mid_run();
    logic [NL-1:0] link;
    for (int k = 0; k < 12; k++) begin
      reset_unit(1);
      start_unit(rnd(0, 10), ORBIT_SHORT, rnd(0, ORBIT_SHORT - 1));
      t_on = 1'b1;
      t_bcr = 1'b1;
      t_req_per_mille = 20;
      t_bad_bcr_per_mille = 2;
      idle(rnd(20, 400));
      t_on = 1'b0;
      // reset in mid-run, then an input in the first cycle after it ends
      reset_unit(rnd(0, 5));
      if (k % 3 != 1) begin
        s_bcr = 1'b1;
        n_first_cycle_bcr++;
      end
      if (k % 3 != 0) begin
        link = one_link();
        s_req |= link;
        n_first_cycle_req++;
      end
      cfg_phase_adj = 4'(rnd(0, 10));
      cycle();
      if (!m_started) begin
        idle(rnd(1, 30));
        s_bcr = 1'b1;
      end
      t_on = 1'b1;
      idle(BUSY_CYCLES * 3);
      t_on = 1'b0;
    end
  endtask

  task automatic sc_random();
    for (int k = 0; k < 30; k++) begin
      longint orbit = rnd(ORBIT_SHORT, 40);
      reset_unit(rnd(0, 6));
      cfg_orbit_len = 12'(orbit);
      t_on = 1'b1;
      t_bcr = 1'b0;
      t_req_per_mille = rnd(1, 60);
      t_bad_bcr_per_mille = 0;
      idle(rnd(0, 50));
      start_unit(rnd(0, 10), orbit, rnd(0, orbit - 1));
      t_bcr = 1'b1;
      t_bad_bcr_per_mille = rnd(0, 5);
      idle(rnd(100, 3000));
    end
    t_on = 1'b0;
  endtask

  // MAIN
  initial begin
    model_reset();
    m_orbit = ORBIT_DEFAULT;
    m_load = 0;
    s_req = '0;
    s_reset_at = 0;
    reset_hold = 3;
    prev_busy = '0;
    prev_bc = '0;

    sc_phase_sweep();
    sc_bcr_checks();
    sc_default_orbit();
    sc_align();
    sc_reset_mid_run();
    sc_random();
    idle(BUSY_CYCLES);

    $display("cycles %0d, links %0d", cyc, NL);
    $display("strobes %0d, pulses %0d, busy ends %0d, ticks %0d, wraps %0d", n_strobe, n_pulse,
             n_busy_fall, n_tick, n_wrap);
    $display("phase errors %0d, orbit errors %0d, ECR %0d, L1A %0d", n_phase_err, n_orbit_err,
             n_ecr, n_l1a);
    $display("first cycle after reset: BCR %0d, request %0d; requests while stopped %0d",
             n_first_cycle_bcr, n_first_cycle_req, n_stopped_req);
    if (errors != 0) fail($sformatf("%0d mismatches", errors));
    if (n_pulse == 0 || n_busy_fall == 0 || n_tick == 0 || n_wrap == 0 || n_phase_err == 0 ||
        n_orbit_err == 0 || n_ecr == 0 || n_l1a == 0 || n_first_cycle_bcr == 0 ||
        n_first_cycle_req == 0)
      fail("a counted event never happened");
    $display("PASS: smp_timing");
    $finish;
  end

endmodule
