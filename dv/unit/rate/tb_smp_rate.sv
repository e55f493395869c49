`timescale 1ps / 1fs
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off MULTIDRIVEN */
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_smp_rate #(
    parameter int NUM_BARREL = 8,
    parameter int NUM_ENDCAP = 16,
    parameter int CNT_W = 32,
    parameter int SEED = 1
);

  `include "smp_defs.vh"
  `include "smp_build.vh"
  `include "smp_slice_map.vh"

  localparam int NL = SMP_NL;
  localparam int KPS = SMP_KPS;
  localparam int REC_W = SMP_REC_W;
  localparam int XING = 11;
  localparam int SLICE_START = (KPS >= 24) ? 1 : 2;
  localparam int BARREL_KEYS = 2 * (NUM_BARREL / 4);
  localparam int NCNT = 2 * NL + 51;
  localparam int WORDS = ((NCNT > 256 ? 256 : NCNT) + 1) / 2;  // words of a flush pass
  localparam int DRAIN = WORDS + 2;  // cycles from the ending boundary to the publish edge
  localparam longint CNT_MAX = (64'd1 << CNT_W) - 1;
  localparam int ORBIT = 16;  // crossings per orbit
  localparam logic [11:0] BC_LOAD = 12'd3;
  localparam longint MAX_CYCLES = 400000;
  localparam string NAME = $sformatf("rate %0d/%0d CNT_W %0d", NUM_BARREL, NUM_ENDCAP, CNT_W);

  // COUNTER INDEX
  localparam int C_MULT1 = 2 * NL;
  localparam int C_MULT2 = 2 * NL + 15;
  localparam int C_PT = 2 * NL + 30;
  localparam int C_XINGS = 2 * NL + 45;
  localparam int C_ONE = 2 * NL + 46;
  localparam int C_MANY = 2 * NL + 47;
  localparam int C_NOT_ISO = 2 * NL + 48;
  localparam int C_XL = 2 * NL + 49;
  localparam int C_XU = 2 * NL + 50;

  // REGISTER WORDS
  localparam logic [9:0] A_CFG = 10'h000;
  localparam logic [9:0] A_CMD = 10'h001;
  localparam logic [9:0] A_STATUS = 10'h002;
  localparam logic [9:0] A_XINGS = 10'h003;
  localparam logic [9:0] A_STICKY = 10'h004;
  localparam logic [9:0] A_CNT = 10'h100;

  logic clk = 1'b0;
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n = 1'b0;
  /* verilator lint_on SYNCASYNCNET */
  logic tim_run = 1'b0;
  logic [3:0] tim_phase = 4'd0;
  logic [11:0] tim_bc = 12'd0;
  logic [KPS*REC_W-1:0] rec = '0;
  logic [KPS-1:0] rem = '0;
  logic [SMP_MULT_VEC_W-1:0] mlt = '0;
  logic [1:0] xch = 2'b00;
  logic [9:0] rbus_addr = '0;
  logic [31:0] rbus_wdata = '0;
  logic [31:0] rbus_wmask = '0;
  logic rbus_write = 1'b0;
  logic req = 1'b0;
  wire ack;
  wire [31:0] rdata;
  wire refuse;
  wire [1:0] irq;

  smp_rate #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP),
      .CNT_W     (CNT_W)
  ) dut (
      .clk_sys         (clk),
      .rst_sys_n       (rst_n),
      .tim_run         (tim_run),
      .tim_phase       (tim_phase),
      .tim_bc          (tim_bc),
      .cfg_bc_load     (BC_LOAD),
      .dec_slice_rec_q (rec),
      .dec_slice_rem_q (rem),
      .mlt_count_q     (mlt),
      .xch_used        (xch),
      .rbus_addr       (rbus_addr),
      .rbus_wdata      (rbus_wdata),
      .rbus_wmask      (rbus_wmask),
      .rbus_write      (rbus_write),
      .rbus_rate_req   (req),
      .rate_ack        (ack),
      .rbus_rate_rdata (rdata),
      .rbus_rate_refuse(refuse),
      .rate_irq        (irq)
  );

  bind smp_rate smp_rate_chk #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP),
      .KPS       (SMP_KPS),
      .REC_W     (SMP_REC_W),
      .WORDS     (WORDS),
      .WORD_W    (WORD_W),
      .CNT_W     (CNT_W)
  ) u_rate_chk (.*);

  always #1136 clk = ~clk;

  // SLICE MAP, as the contract gives it
  function automatic int pos_link(int pos, int slice);
    if (pos < BARREL_KEYS) return slice_link(0, NUM_BARREL, slice * (NUM_BARREL / 4) + pos / 2);
    return slice_link(NUM_BARREL, NUM_ENDCAP, slice * (NUM_ENDCAP / 4) + (pos - BARREL_KEYS) / 4);
  endfunction

  function automatic int pos_slot(int pos);
    return (pos < BARREL_KEYS) ? pos % 2 : (pos - BARREL_KEYS) % 4;
  endfunction

  // FAILURE
  int errors = 0;

  function automatic void error(string text);
    errors++;
    if (errors <= 20) $display("ERROR: %s cycle %0d: %s", NAME, cycle, text);
  endfunction

  // CROSSING STIMULUS
  typedef struct {
    bit used[104][4];
    bit removed[104][4];
    bit not_iso[104][4];
    int pt[104][4];
    int mult[15];
    bit xl, xu;
  } xing_t;

  int mode = 0;  // 0 random, 1 every candidate valid, 2 idle
  xing_t stim;
  longint unsigned inc[NCNT];

  function automatic void make_xing();
    for (int l = 0; l < NL; l++) begin
      for (int s = 0; s < 4; s++) begin
        bit slot = (l < NUM_BARREL) ? (s < 2) : 1'b1;
        int r = $urandom_range(0, 99);
        stim.used[l][s] = slot && ((mode == 1) || (mode == 0 && r < 40));
        stim.removed[l][s] = slot && !stim.used[l][s] && mode == 0 && r >= 40 && r < 46;
        stim.not_iso[l][s] = stim.used[l][s] && ((mode == 1) || $urandom_range(0, 2) == 0);
        stim.pt[l][s] = stim.used[l][s] ? ((mode == 1) ? 15 : $urandom_range(1, 15)) : 0;
      end
    end
    for (int k = 0; k < 15; k++) stim.mult[k] = (mode == 2) ? 0 : $urandom_range(0, 7);
    stim.xl = (mode == 1) || (mode == 0 && $urandom_range(0, 1) == 1);
    stim.xu = (mode == 1) || (mode == 0 && $urandom_range(0, 2) == 1);
  endfunction

  // Increments of one crossing, from the stimulus alone
  function automatic void count_xing(int link);
    int removed = 0;
    foreach (inc[i]) inc[i] = 0;
    for (int l = 0; l < NL; l++) begin
      for (int s = 0; s < 4; s++) begin
        if (stim.used[l][s]) begin
          inc[l]++;
          if (stim.not_iso[l][s]) inc[C_NOT_ISO]++;
          if (l == link) inc[C_PT+stim.pt[l][s]-1]++;
        end
        if (stim.removed[l][s]) begin
          inc[NL+l]++;
          removed++;
        end
      end
    end
    for (int k = 0; k < 15; k++) begin
      if (stim.mult[k] >= 1) inc[C_MULT1+k] = 1;
      if (stim.mult[k] >= 2) inc[C_MULT2+k] = 1;
    end
    inc[C_XINGS] = 1;
    inc[C_ONE] = (removed == 1);
    inc[C_MANY] = (removed >= 2);
    inc[C_XL] = stim.xl;
    inc[C_XU] = stim.xu;
  endfunction

  function automatic void drive_slice(int slice);
    for (int pos = 0; pos < KPS; pos++) begin
      int l = pos_link(pos, slice);
      int s = pos_slot(pos);
      logic [REC_W-1:0] r = '0;
      if (stim.used[l][s]) begin
        r = REC_W'($urandom());
        r[SMP_REC_PT_LSB+:4] = 4'(stim.pt[l][s]);
        r[SMP_REC_NOT_ISO] = stim.not_iso[l][s];
      end
      rec[REC_W*pos+:REC_W] <= r;
      rem[pos] <= stim.removed[l][s];
    end
  endfunction

  function automatic void drive_garbage();
    for (int pos = 0; pos < KPS; pos++) rec[REC_W*pos+:REC_W] <= REC_W'({$urandom(), $urandom()});
    rem <= KPS'({$urandom(), $urandom(), $urandom(), $urandom()});
  endfunction

  // MODEL
  // Written from the contract: decisions in cycle 0 with the registers held
  // there, writes applied at the edge that ends their first access cycle.
  bit m_en, m_hold, m_pend, m_active, m_drain, m_ready, m_skipped, m_valid;
  int m_link, m_orbits, m_int_link, m_int_orbits, m_orbit_cnt;
  int m_seq;
  longint m_xings;
  longint m_pub_cycle;
  longint unsigned m_cur[NCNT];
  longint unsigned m_end[NCNT];
  longint unsigned m_snap[NCNT];
  int m_xing_in = 0;  // crossings of the running interval

  function automatic void model_reset();
    m_en = 0;
    m_hold = 0;
    m_link = 0;
    m_orbits = 1;
    m_pend = 0;
    m_active = 0;
    m_drain = 0;
    m_ready = 0;
    m_skipped = 0;
    m_valid = 0;
    m_seq = 0;
    m_xings = 0;
    foreach (m_cur[i]) m_cur[i] = 0;
  endfunction

  function automatic longint unsigned sat(longint unsigned v);
    return (v > CNT_MAX) ? CNT_MAX : v;
  endfunction

  // COVER POINTS
  int cv_taken, cv_skipped, cv_hold, cv_snap_end, cv_orbits0, cv_link_change, cv_drop;
  int cv_saturated, cv_read_publish, cv_consecutive, cv_drop_drain, cv_reset_mid;
  int cv_cfg_cycle[XING];
  longint last_boundary = -100;
  bit skip_now;  // SKIPPED set at this edge, which a W1C does not clear

  // Cycle 0 of a crossing
  bit trace = 0;
  initial trace = $test$plusargs("trace");

  function automatic void model_xing0();
    bit boundary = (tim_bc == BC_LOAD);
    if (trace) $display("%0d x0 bc %0d en %0d hold %0d pend %0d act %0d drain %0d orb %0d/%0d | dut act %0d start %0d end %0d drop %0d skip %0d",
        cycle, tim_bc, m_en, m_hold, m_pend, m_active, m_drain, m_orbit_cnt, m_int_orbits,
        dut.rate_active_q, dut.rate_start, dut.rate_end, dut.rate_drop, dut.rate_skip);
    if (boundary) begin
      if (cycle - last_boundary == XING) cv_consecutive++;
      last_boundary = cycle;
    end
    if (!m_en) begin
      if (m_active) cv_drop++;
      if (m_active && m_drain) cv_drop_drain++;
      m_active = 0;
      m_pend = 0;
    end else if (boundary && m_drain) begin
      m_skipped = 1;
      skip_now = 1;
      cv_skipped++;
    end else if (boundary && !m_active) begin
      m_active = 1;
      m_int_link = m_link;
      m_int_orbits = m_orbits;
      m_orbit_cnt = 0;
      m_xing_in = 0;
      foreach (m_cur[i]) m_cur[i] = 0;
    end else if (boundary) begin
      bit reach;
      cv_taken++;
      if (m_orbit_cnt < 65535) m_orbit_cnt++;
      reach = (m_int_orbits != 0) && (m_orbit_cnt >= m_int_orbits);
      if ((reach || m_pend) && m_hold) cv_hold++;
      if ((reach || m_pend) && !m_hold) begin
        if (m_pend && !reach) cv_snap_end++;
        if (m_int_orbits == 0) cv_orbits0++;
        if (m_link != m_int_link) cv_link_change++;
        m_end = m_cur;
        m_drain = 1;
        m_pub_cycle = cycle + DRAIN - 1;
        m_pend = 0;
        m_int_link = m_link;
        m_int_orbits = m_orbits;
        m_orbit_cnt = 0;
        m_xing_in = 0;
        foreach (m_cur[i]) m_cur[i] = 0;
      end
    end
    if (m_active) begin
      count_xing(m_int_link);
      foreach (m_cur[i]) m_cur[i] += inc[i];
      m_xing_in++;
    end
  endfunction

  function automatic void model_publish();
    bit saturated = 0;
    foreach (m_snap[i]) begin
      m_snap[i] = sat(m_end[i]);
      if (m_end[i] > CNT_MAX) saturated = 1;
    end
    if (saturated) cv_saturated++;
    m_xings = sat(m_end[C_XINGS]);
    m_seq = (m_seq + 1) % 65536;
    m_valid = 1;
    m_ready = 1;
    m_drain = 0;
  endfunction

  function automatic logic [31:0] model_reg(logic [9:0] addr);
    case (addr)
      A_CFG: return {16'(m_orbits), 1'b0, 7'(m_link), 6'd0, m_hold, m_en};
      A_STATUS: return {13'd0, m_pend, m_drain, m_active, 16'(m_seq)};
      A_XINGS: return 32'(m_xings);
      A_STICKY: return {30'd0, m_skipped, m_ready};
      default: return 32'd0;
    endcase
  endfunction

  // BUS
  // One transfer at a time. The request stays high until the ack, then
  // falls for at least one cycle, as the register file drives it.
  longint cycle = 0;
  int bus_wait = 0;  // access cycles seen so far
  int bus_gap = 0;
  logic [31:0] bus_expect;
  bit bus_expect_set;
  int bus_seq_at_issue;
  int bus_weights[6] = '{40, 20, 15, 10, 10, 5};  // counter, register, cfg, snap, w1c, other write
  int cfg_orbits_pick[4] = '{1, 1, 2, 0};
  int reads_checked = 0;

  function automatic void bus_start();
    int total = 0;
    int pick;
    foreach (bus_weights[i]) total += bus_weights[i];
    pick = $urandom_range(0, total - 1);
    rbus_wmask <= 32'hffff_ffff;
    rbus_write <= 1'b1;
    req <= 1'b1;
    bus_wait = 0;
    if (pick < bus_weights[0]) begin
      rbus_write <= 1'b0;
      rbus_addr <= A_CNT + 10'($urandom_range(0, NCNT + 8));
    end else if ((pick -= bus_weights[0]) < bus_weights[1]) begin
      rbus_write <= 1'b0;
      rbus_addr <= 10'($urandom_range(0, 6));
    end else if ((pick -= bus_weights[1]) < bus_weights[2]) begin
      logic [31:0] w = 32'($urandom());
      w[31:16] = 16'(cfg_orbits_pick[$urandom_range(0, 3)]);
      w[14:8] = ($urandom_range(0, 9) == 0) ? 7'($urandom_range(NL, 127)) : 7'($urandom_range(0, NL - 1));
      w[0] = ($urandom_range(0, 15) != 0);
      w[1] = ($urandom_range(0, 5) == 0);
      rbus_addr <= A_CFG;
      rbus_wdata <= w;
      if ($urandom_range(0, 7) == 0) rbus_wmask <= {{16{1'b0}}, 16'hffff};
    end else if ((pick -= bus_weights[2]) < bus_weights[3]) begin
      rbus_addr  <= A_CMD;
      rbus_wdata <= 32'd1;
    end else if ((pick -= bus_weights[3]) < bus_weights[4]) begin
      rbus_addr  <= A_STICKY;
      rbus_wdata <= 32'($urandom_range(0, 3));
    end else begin
      rbus_addr  <= ($urandom_range(0, 1) == 1) ? A_STATUS : A_CNT + 10'($urandom_range(0, 100));
      rbus_wdata <= $urandom();
    end
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // First access cycle, before this edge applies anything
  function automatic void bus_issue();
    bit counter = rbus_addr >= A_CNT;
    int index = rbus_addr - A_CNT;
    bus_expect_set = 0;
    if (!rbus_write && counter) begin
      bus_expect = (m_valid && index < NCNT) ? 32'(m_snap[index]) : 32'd0;
      bus_expect_set = 1;
      bus_seq_at_issue = m_seq;
    end
  endfunction

  // Ack cycle, before this edge applies anything
  function automatic void bus_ack();
    bit counter = rbus_addr >= A_CNT;
    if (rbus_write) begin
      bit bad_link;
      logic [31:0] cfg = model_reg(A_CFG);
      logic [31:0] next = merge(cfg, rbus_wdata, rbus_wmask);
      bad_link = (rbus_addr == A_CFG) && (next[14:8] >= NL);
      if (bus_wait != 1) error($sformatf("write to %03x acked in access cycle %0d", rbus_addr, bus_wait));
      if (refuse !== bad_link) error($sformatf("write to %03x refuse %0d, expected %0d", rbus_addr, refuse, bad_link));
      if (!bad_link && rbus_addr == A_CFG) begin
        m_en = next[0];
        m_hold = next[1];
        m_link = next[14:8];
        m_orbits = next[31:16];
        cv_cfg_cycle[tim_phase]++;
      end
      if (rbus_addr == A_CMD && rbus_wdata[0] && rbus_wmask[0] && m_en) m_pend = 1;
      if (rbus_addr == A_STICKY && rbus_wmask[0] && rbus_wdata[0]) m_ready = 0;
      if (rbus_addr == A_STICKY && rbus_wmask[1] && rbus_wdata[1] && !skip_now) m_skipped = 0;
    end else if (counter) begin
      if (bus_wait != 2) error($sformatf("counter read acked in access cycle %0d", bus_wait));
      if (rdata !== bus_expect)
        error($sformatf("counter %0d read %0d, expected %0d (snapshot %0d)", rbus_addr - A_CNT,
                        rdata, bus_expect, bus_seq_at_issue));
      if (m_seq != bus_seq_at_issue) cv_read_publish++;
      reads_checked++;
    end else begin
      logic [31:0] expect_value = model_reg(rbus_addr);
      if (bus_wait != 1) error($sformatf("register read acked in access cycle %0d", bus_wait));
      if (rdata !== expect_value)
        error($sformatf("register %03x read %08x, expected %08x", rbus_addr, rdata, expect_value));
      reads_checked++;
    end
  endfunction

  // CLOCKED TESTBENCH
  int xing_index = 0;
  int bcr_plan = -1;  // crossing whose bunch counter is forced to BC_LOAD
  bit bus_on = 0;
  bit bus_hold_off = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (irq !== {m_skipped, m_ready}) error($sformatf("irq %b, expected %b", irq, {m_skipped, m_ready}));
      skip_now = 0;

      // The edge that ends this cycle: decisions first, then writes and
      // the publish, in that order.
      // Reads see the state of this cycle, so they are checked first.
      if (req) begin
        bus_wait++;
        if (bus_wait == 1) bus_issue();
        if (ack && !rbus_write) bus_ack();
      end

      if (tim_run && tim_phase == 4'd0) model_xing0();

      if (req) begin
        if (ack) begin
          if (rbus_write) bus_ack();
          req <= 1'b0;
          bus_gap = $urandom_range(1, 3);
        end else if (bus_wait > 2) begin
          error("no ack by the third access cycle");
          req <= 1'b0;
        end
      end else if (bus_on && !bus_hold_off) begin
        if (bus_gap > 0) bus_gap--;
        else bus_start();
      end

      if (m_drain && cycle == m_pub_cycle) model_publish();

    end

    // NEXT CYCLE
    if (tim_run) begin
      automatic int next_phase = (tim_phase == 4'd10) ? 0 : tim_phase + 1;
      tim_phase <= 4'(next_phase);
      if (next_phase == 0) begin
        xing_index++;
        if (xing_index == bcr_plan) tim_bc <= BC_LOAD;
        else tim_bc <= (tim_bc == 12'(ORBIT - 1)) ? 12'd0 : tim_bc + 12'd1;
        make_xing();
      end
      if (next_phase >= SLICE_START + 1 && next_phase <= SLICE_START + 4) drive_slice(next_phase - SLICE_START - 1);
      else drive_garbage();
      if (next_phase == SLICE_START + 5) begin
        for (int k = 0; k < 15; k++) mlt[3*k+:3] <= 3'(stim.mult[k]);
      end
      if (next_phase == 4) xch <= {stim.xu, stim.xl};
    end
  end

  // TASKS
  task automatic wait_xings(int count);
    repeat (count * XING) @(posedge clk);
  endtask

  task automatic bus_idle();
    bus_on = 0;
    while (req) @(posedge clk);
    @(posedge clk);
  endtask

  // A single write outside the random traffic
  task automatic write_reg(logic [9:0] addr, logic [31:0] data);
    bus_idle();
    rbus_addr <= addr;
    rbus_wdata <= data;
    rbus_wmask <= 32'hffff_ffff;
    rbus_write <= 1'b1;
    req <= 1'b1;
    bus_wait = 0;
    @(posedge clk);
    while (req) @(posedge clk);
  endtask

  task automatic wait_boundary();
    while (!(tim_run && tim_phase == 4'd0 && tim_bc == BC_LOAD)) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic start_run();
    @(posedge clk);
    tim_run <= 1'b1;
    tim_phase <= 4'd0;
    tim_bc <= 12'd0;
    make_xing();
  endtask

  // Dump every counter after the next publish
  task automatic dump_after_publish();
    int seq = m_seq;
    while (m_seq == seq) @(posedge clk);
    bus_idle();
    for (int i = 0; i < NCNT + 2; i++) begin
      rbus_addr <= A_CNT + 10'(i);
      rbus_write <= 1'b0;
      req <= 1'b1;
      bus_wait = 0;
      @(posedge clk);
      while (req) @(posedge clk);
      @(posedge clk);
    end
  endtask

  initial begin
    bit bad;
    process::self().srandom(SEED);
    model_reset();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    start_run();

    // BEFORE THE FIRST PUBLISH
    bus_on = 1;
    wait_xings(20);

    // DIRECTED: one orbit per interval, full dumps
    $display("%s: cycle %0d, %s", NAME, cycle, "directed");
    write_reg(A_CFG, 32'h0001_0001);
    dump_after_publish();
    dump_after_publish();
    write_reg(A_CFG, {16'd2, 1'b0, 7'(NL - 1), 8'h01});
    dump_after_publish();
    bus_on = 1;

    // RANDOM TRAFFIC, writes in every cycle of the crossing
    $display("%s: cycle %0d, %s", NAME, cycle, "random traffic");
    wait_xings(600);

    // BCR OUT OF PHASE: boundaries in consecutive crossings
    $display("%s: cycle %0d, %s", NAME, cycle, "bcr out of phase");
    for (int n = 0; n < 6; n++) begin
      write_reg(A_CFG, {16'(n % 3), 1'b0, 7'($urandom_range(0, NL - 1)), 8'h01});
      bus_on = 1;
      wait_boundary();
      bcr_plan = xing_index + 1;
      wait_xings(2 * ORBIT);
      bcr_plan = xing_index + $urandom_range(1, 8);
      wait_xings(2 * ORBIT);
    end

    // SNAP WRITES IN CONSECUTIVE CROSSINGS, ORBITS 0
    $display("%s: cycle %0d, %s", NAME, cycle, "snap writes in consecutive crossings");
    write_reg(A_CFG, 32'h0000_0001);
    for (int n = 0; n < 6; n++) begin
      wait_xings($urandom_range(1, 2 * ORBIT));
      write_reg(A_CMD, 32'd1);
      wait_xings(1);
      write_reg(A_CMD, 32'd1);
    end
    dump_after_publish();

    // HOLD ACROSS THE ENDING BOUNDARY
    $display("%s: cycle %0d, %s", NAME, cycle, "hold across the ending boundary");
    write_reg(A_CFG, 32'h0001_0001);
    write_reg(A_CMD, 32'd1);
    dump_after_publish();
    write_reg(A_CFG, 32'h0001_0003);
    wait_xings(3 * ORBIT);
    write_reg(A_CFG, 32'h0001_0001);
    dump_after_publish();

    // DISABLE IN AN INTERVAL AND IN A DRAIN
    $display("%s: cycle %0d, %s", NAME, cycle, "disable in an interval and in a drain");
    write_reg(A_CFG, 32'h0001_0000);
    wait_xings(2 * ORBIT);
    write_reg(A_CFG, 32'h0001_0001);
    wait_boundary();
    wait_boundary();
    write_reg(A_CFG, 32'h0001_0000);
    write_reg(A_CFG, 32'h0001_0001);
    bus_on = 1;
    wait_xings(4 * ORBIT);

    // EVERY CANDIDATE VALID, long intervals
    $display("%s: cycle %0d, %s", NAME, cycle, "every candidate valid");
    mode = 1;
    write_reg(A_CFG, {16'd4, 1'b0, 7'(NL - 1), 8'h01});
    dump_after_publish();
    dump_after_publish();
    bus_on = 1;
    wait_xings(200);
    mode = 0;

    // RESET IN AN INTERVAL
    $display("%s: cycle %0d, %s", NAME, cycle, "reset in an interval");
    wait_xings(ORBIT + 5);
    bus_idle();
    if (m_active) cv_reset_mid++;
    #300 rst_n = 1'b0;
    tim_run <= 1'b0;
    model_reset();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    start_run();
    bus_on = 1;
    wait_xings(30);
    write_reg(A_CFG, 32'h0001_0001);
    bus_on = 1;
    wait_xings(200);
    bus_idle();

    // RESULTS
    $display("%s: %0d reads checked", NAME, reads_checked);
    $display("cover: rate_boundary_taken %0d", cv_taken);
    $display("cover: rate_boundary_skipped %0d", cv_skipped);
    $display("cover: rate_boundary_consecutive %0d", cv_consecutive);
    $display("cover: rate_hold_extended %0d", cv_hold);
    $display("cover: rate_snap_end %0d", cv_snap_end);
    $display("cover: rate_orbits_zero_end %0d", cv_orbits0);
    $display("cover: rate_link_change %0d", cv_link_change);
    $display("cover: rate_disable_drop %0d", cv_drop);
    $display("cover: rate_disable_in_drain %0d", cv_drop_drain);
    $display("cover: rate_saturated %0d", cv_saturated);
    $display("cover: rate_publish_during_read %0d", cv_read_publish);
    $display("cover: rate_reset_in_interval %0d", cv_reset_mid);
    bad = 0;
    foreach (cv_cfg_cycle[i]) begin
      $display("cover: rate_cfg_write_cycle_%0d %0d", i, cv_cfg_cycle[i]);
      if (cv_cfg_cycle[i] == 0) bad = 1;
    end
    if (cv_taken == 0 || cv_skipped == 0 || cv_consecutive == 0 || cv_hold == 0 || cv_snap_end == 0 ||
        cv_orbits0 == 0 || cv_link_change == 0 || cv_drop == 0 || cv_read_publish == 0 ||
        cv_reset_mid == 0 || (CNT_W < 16 && cv_saturated == 0))
      bad = 1;
    if (bad) error("a cover point of the unit was not reached");
    if (errors == 0) $display("PASS: %s", NAME);
    else begin
      $display("FAIL: %s %0d errors", NAME, errors);
      $fatal(1);
    end
    $finish;
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > MAX_CYCLES) begin
      error("watchdog");
      $display("FAIL: %s watchdog", NAME);
      $fatal(1);
    end
  end

endmodule
