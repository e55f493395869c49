`timescale 1ps / 1fs
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
module tb_smp_l1 #(
    parameter int NUM_BARREL = 8,
    parameter int NUM_ENDCAP = 16,
    parameter int SEED = 1
);

  `include "smp_defs.vh"
  `include "smp_build.vh"

  localparam int NL = SMP_NL;
  localparam int REC_W = SMP_REC_W;
  localparam int IDX_W = SMP_IDX_W;
  localparam int SORT_FIRST = SMP_TX_START - 1;  // first cycle of the sorter result
  localparam int MULT_FIRST = 6;  // multiplicities hold from cycle 6 to 16
  localparam int USED_FIRST = 2;  // used links hold from cycle 2 to 12
  localparam int XING = 11;
  localparam int RB = (NL > 64) ? 11 : 10;
  localparam int FILL_XINGS = 130;
  localparam int MAX_CYCLES = 400000;
  localparam string NAME = (NUM_BARREL == 32) ? "l1 large" : "l1 small";

  // REGISTER WORDS
  localparam logic [9:0] REG_CFG = 10'd0;
  localparam logic [9:0] REG_STATUS = 10'd1;
  localparam logic [9:0] REG_EVCNT = 10'd2;
  localparam logic [9:0] REG_OVF = 10'd3;
  localparam logic [9:0] REG_STICKY = 10'd4;

  logic clk;
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n = 1'b0;
  /* verilator lint_on SYNCASYNCNET */
  logic tim_run = 1'b0;
  logic tim_strobe = 1'b0;
  logic tim_last = 1'b0;
  logic [3:0] tim_phase = '0;
  logic [11:0] tim_bc = '0;
  logic tim_l1a = 1'b0;
  logic tim_ecr = 1'b0;
  logic [11:0] cfg_orbit_len = 12'd3564;
  logic [11:0] cfg_trig_age = '0;
  logic [16*REC_W-1:0] srt_top_rec_q = '0;
  logic [44:0] mlt_count_q = '0;
  logic [NL-1:0] dec_used_q = '0;
  logic [9:0] rbus_addr = '0;
  logic [31:0] rbus_wdata = '0;
  logic [31:0] rbus_wmask = '0;
  logic rbus_l1_wr = 1'b0;
  wire [31:0] rbus_l1_rdata;
  wire rbus_l1_refuse;
  wire l1_irq;
  wire [63:0] ro_tdata;
  wire ro_tvalid;
  logic ro_tready = 1'b0;
  wire ro_tlast;
  wire busy;

  initial begin
    clk = 1'b0;
    forever #1136 clk = ~clk;
  end

  smp_l1 #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP)
  ) u_dut (
      .clk_sys       (clk),
      .rst_sys_n     (rst_n),
      .tim_run       (tim_run),
      .tim_strobe    (tim_strobe),
      .tim_last      (tim_last),
      .tim_phase     (tim_phase),
      .tim_bc        (tim_bc),
      .tim_l1a       (tim_l1a),
      .tim_ecr       (tim_ecr),
      .cfg_orbit_len (cfg_orbit_len),
      .cfg_trig_age  (cfg_trig_age),
      .srt_top_rec_q (srt_top_rec_q),
      .mlt_count_q   (mlt_count_q),
      .dec_used_q    (dec_used_q),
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

  bind smp_l1 smp_l1_chk #(.NUM_LINKS(NUM_BARREL + NUM_ENDCAP)) u_l1_chk (.*);

  // FAILURE
  int errors = 0;

  function automatic void error(input string what);
    errors++;
    if (errors <= 20) $display("%s: cycle %0d: %s", NAME, cycle, what);
  endfunction

  task automatic finish();
    for (int w = 1; w <= 3; w++) begin
      $display("%s: rate W=%0d, %0d events, %0d beats in %0d cycles with ro_tready high and a copied beat waiting (%0.4f per cycle), %0d cycles in copy shadows, %0.4f per cycle outside them",
               NAME, w, rate_events[w], rate_beats[w], rate_cycles[w],
               real'(rate_beats[w]) / rate_cycles[w], rate_excused[w],
               real'(rate_beats[w]) / (rate_cycles[w] - rate_excused[w]));
      if (rate_events[w] < 100) error($sformatf("only %0d events measured at W=%0d",
                                                rate_events[w], w));
    end
    if (errors == 0) begin
      $display("%s: %0d events, %0d refused, %0d beats checked, %0d register reads in traffic",
               NAME, events_out, refused_total, beats_out, live_reads);
      $display("PASS: %s", NAME);
      $finish;
    end else begin
      $display("FAIL: %s %0d errors", NAME, errors);
      $fatal(1);
    end
  endtask

  // SYNTHETIC RECORDS
  // Every field of crossing n is a hash of n, so any crossing can be
  // recomputed when its record is expected.
  function automatic logic [31:0] mix(input int unsigned a, input int unsigned b);
    logic [31:0] x;
    x = a * 32'h9E37_79B1 ^ (b + 32'h7F4A_7C15) * 32'h85EB_CA77 ^ SEED;
    x ^= x >> 15;
    x *= 32'h2C1B_3C6D;
    x ^= x >> 12;
    x *= 32'h297A_2D39;
    x ^= x >> 15;
    return x;
  endfunction

  function automatic logic [REC_W-1:0] cand_rec(input int n, input int pos);
    logic [31:0] h = mix(n, pos);
    logic [REC_W-1:0] rec = '0;
    logic [IDX_W-1:0] index = IDX_W'(h[31:16] % SMP_NCAND);
    if (h[7:4] == 4'd0 || pos > int'(h[3:0]) + 8) return '0;  // empty position
    rec[SMP_REC_ROI_LSB+:8] = h[15:8];
    rec[SMP_REC_FLAGS_LSB+:4] = h[19:16];
    rec[SMP_REC_IDXN_LSB+:IDX_W] = ~index;
    rec[SMP_REC_PT_LSB+:4] = h[7:4];
    return rec;
  endfunction

  function automatic logic [44:0] mult_of(input int n);
    return {mix(n, 100)[12:0], mix(n, 101)};
  endfunction

  function automatic logic [NL-1:0] used_of(input int n);
    logic [127:0] v = {mix(n, 200), mix(n, 201), mix(n, 202), mix(n, 203)};
    return v[NL-1:0];
  endfunction

  function automatic logic [31:0] cand_field(input logic [REC_W-1:0] rec);
    logic [31:0] f = '0;
    if (rec[SMP_REC_PT_LSB+:4] == 4'd0) return '0;
    f[7:0] = rec[SMP_REC_ROI_LSB+:8];
    f[11:8] = rec[SMP_REC_PT_LSB+:4];
    f[15:12] = rec[SMP_REC_FLAGS_LSB+:4];
    f[16+:IDX_W] = ~rec[SMP_REC_IDXN_LSB+:IDX_W];
    return f;
  endfunction

  // CROSSING COUNT AND BUNCH COUNTER
  int cycle = 0;
  int run_cycle = -1;  // cycles since the first strobe, -1 before it
  int bc_load = 0;
  int orbit = 3564;
  int trig_age = 0;

  function automatic int bc_of(input int n);
    return (bc_load + n) % orbit;
  endfunction

  function automatic logic [11:0] frame_bcid(input int n);
    return 12'((bc_of(n) - trig_age + orbit) % orbit);
  endfunction

  function automatic logic [63:0] record_beat(input int n, input int beat);
    logic [127:0] used;
    if (n < 0) return '0;
    used = 128'(used_of(n));
    if (beat < 8) return {cand_field(cand_rec(n, 2 * beat + 1)), cand_field(cand_rec(n, 2 * beat))};
    if (beat == 8) return {frame_bcid(n), 7'd0, mult_of(n)};
    if (beat == 9) return used[63:0];
    return used[127:64];
  endfunction

  // Trigger-path results of the crossing whose hold window covers this cycle
  function automatic int source_xing(input int first);
    if (run_cycle < first) return -1000;
    return (run_cycle - first) / XING;
  endfunction

  task automatic drive_trigger();
    int n;
    n = source_xing(SORT_FIRST);
    for (int pos = 0; pos < 16; pos++) begin
      srt_top_rec_q[pos*REC_W+:REC_W] = (n < 0) ? REC_W'($urandom) : cand_rec(n, pos);
    end
    n = source_xing(MULT_FIRST);
    mlt_count_q = (n < 0) ? {13'($urandom), 32'($urandom)} : mult_of(n);
    n = source_xing(USED_FIRST);
    dec_used_q = (n < 0) ? NL'({$urandom, $urandom, $urandom, $urandom}) : used_of(n);
  endtask

  // PIPELINE MEMORY PADDING
  // Every bit of a record word above its packed fields is written as zero,
  // so the memory content depends on the crossing alone.
  localparam int PAIR_W = 2 * REC_W;
  localparam int INFO_W = SMP_BCID_W + SMP_MULT_VEC_W;
  localparam int PM_W = ((PAIR_W * 4 + INFO_W <= 256) && (PAIR_W * 4 + NL <= 256)) ? 256 : 512;
  localparam int PAIRS0 = ((PM_W - INFO_W) / PAIR_W > 8) ? 8 : (PM_W - INFO_W) / PAIR_W;
  localparam int USED0_W = PAIR_W * PAIRS0 + INFO_W;
  localparam int USED1_W = PAIR_W * (8 - PAIRS0) + NL;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_rec.u_pipe_ram.ce && u_dut.u_rec.u_pipe_ram.we) begin
      if ((u_dut.u_rec.u_pipe_ram.wdata >> (u_dut.u_rec.u_pipe_ram.addr[0] ? USED1_W : USED0_W))
          != '0)
        error($sformatf("pipeline memory word %0d written with pad bits set",
                        u_dut.u_rec.u_pipe_ram.addr));
    end
  end

  // REFERENCE MODEL
  // Port time: an L1A or ECR of cycle s is the port sample, which the
  // timing unit passes on in cycle s + 1.
  typedef struct {
    logic [63:0] data;
    logic last;
    logic mem;  // record beat of a written record
    int window;
  } beat_t;

  beat_t expected[$];
  int stored = 0;  // events stored in this cycle
  int stored_prev = 0;
  int accepted_prev = 0;
  int last_prev = 0;
  int evcnt = 0;
  bit lost = 1'b0;
  int ovf = 0;
  bit sticky = 1'b0;
  int seen_xing = -1;
  int cfg_latency = 100;
  int cfg_window = 1;
  int cfg_thr = 6;
  int act_latency = 100;
  int act_window = 1;
  int thr_prev = 6;
  bit filled_prev = 1'b0;
  int events_out = 0;
  int beats_out = 0;
  int refused_total = 0;
  int accepted_total = 0;
  bit port_l1a = 1'b0;
  bit port_ecr = 1'b0;

  // Copy schedule of stored events: the cycle each one is copied in, its
  // beats, and its copy cycles
  int copy_done_at[$];
  int copy_beats[$];
  bit copy_cycle_at[int];

  function automatic int cur_xing();
    return (run_cycle < 0) ? -1 : run_cycle / XING;
  endfunction

  task automatic model_ttc(input bit ovf_write, input bit sticky_clear);
    int t;
    bit refused;
    refused = 1'b0;
    if (port_ecr) evcnt = 0;
    t = cur_xing();
    if (port_l1a && tim_run && t >= 0 && seen_xing != t) begin
      seen_xing = t;
      if (stored == 8) begin
        refused = 1'b1;
        refused_total++;
        lost = 1'b1;
        if (ovf < 65535) ovf++;
      end else begin
        beat_t b;
        b.data = '0;
        b.data[23:0] = 24'(evcnt);
        b.data[35:24] = 12'(bc_of(t));
        b.data[37:36] = 2'(act_window);
        b.data[46:40] = 7'(act_latency);
        b.data[48] = lost;
        b.data[49] = (t - act_latency) < 0;
        b.last = 1'b0;
        b.mem = 1'b0;
        b.window = act_window;
        expected.push_back(b);
        for (int r = 0; r < act_window; r++) begin
          for (int k = 0; k < RB; k++) begin
            b.data = record_beat(t - act_latency + r, k);
            b.last = (r == act_window - 1) && (k == RB - 1);
            b.mem = (t - act_latency + r) >= 0;
            expected.push_back(b);
          end
        end
        for (int k = 3; k <= 2 * act_window + 2; k++) copy_cycle_at[xing_cycle(t + 1, k)] = 1'b1;
        copy_done_at.push_back(xing_cycle(t + 1, 2 * act_window + 3));
        copy_beats.push_back(1 + act_window * RB);
        lost = 1'b0;
        accepted_prev = 1;
        accepted_total++;
      end
      evcnt = (evcnt + 1) % (1 << 24);
    end
    if (ovf_write) ovf = 0;
    sticky = (sticky && !sticky_clear) || refused;
  endtask

  // STIMULUS CONTROL
  int l1a_permille = 50;  // per crossing
  bit l1a_every = 1'b0;
  int ecr_permille = 0;
  int ready_permille = 1000;
  int stall_left = 0;
  int stall_permille = 0;
  int stall_max = 0;
  int l1a_cycle = 0;  // cycle of the crossing that gets the L1A
  bit l1a_double = 1'b0;
  bit quiet = 1'b0;
  int l1a_burst_end = -1;  // L1A in every cycle up to this one
  bit l1a_at[int];  // directed L1As by cycle, also while quiet

  // REGISTER ACCESS, one per cycle, applied by the main loop
  bit reg_pending = 1'b0;
  bit reg_write;
  logic [9:0] reg_addr;
  logic [31:0] reg_wdata;
  logic [31:0] reg_wmask;
  bit reg_done = 1'b0;
  logic [31:0] reg_rdata;
  bit reg_refused;

  task automatic reg_access(input bit write, input logic [9:0] addr, input logic [31:0] data,
                            input logic [31:0] mask, output logic [31:0] rdata, output bit refused);
    reg_write = write;
    reg_addr = addr;
    reg_wdata = data;
    reg_wmask = mask;
    reg_done = 1'b0;
    reg_pending = 1'b1;
    while (!reg_done) @(posedge clk);
    rdata = reg_rdata;
    refused = reg_refused;
  endtask

  // Field of a masked register write
  function automatic int merge_field(input int old, input int lsb, input int width);
    logic [31:0] field = ((32'd1 << width) - 32'd1) << lsb;
    logic [31:0] merged = ((32'(old) << lsb) & ~reg_wmask) | (reg_wdata & reg_wmask);
    return int'((merged & field) >> lsb);
  endfunction

  task automatic write_cfg(input int latency, input int window, input int thr, input bit legal);
    logic [31:0] rdata;
    bit refused;
    reg_access(1'b1, REG_CFG, 32'(latency) | (32'(window) << 8) | (32'(thr) << 12), '1, rdata,
               refused);
    if (refused == legal) error($sformatf("L1_CFG %0d/%0d/%0d refused %0b", latency, window, thr,
                                          refused));
  endtask

  task automatic check_reg(input logic [9:0] addr, input logic [31:0] want, input string what);
    logic [31:0] rdata;
    bit refused;
    reg_access(1'b0, addr, '0, '0, rdata, refused);
    if (rdata !== want) error($sformatf("%s read %h, expected %h", what, rdata, want));
  endtask

  // MAIN LOOP
  // Inputs change and outputs are checked at the falling edge, so both
  // belong to the cycle that ends at the next rising edge.
  logic [63:0] held_data;
  bit held_last;
  bit held = 1'b0;
  bit first_after_reset = 1'b0;
  bit sticky_d1 = 1'b0;
  bit sticky_d2 = 1'b0;
  int run_start = -1;  // cycle of the first strobe after a BCR
  bit timing_on = 1'b0;
  int ovf_d1 = 0;  // refusal count before the last model step
  bit ovf_write_d1 = 1'b0;
  int live_reads = 0;

  // READOUT RATE
  // ro_tvalid must be high in cycle c when the events copied by cycle c - 2
  // have more beats than were transferred before c, unless c - 2 is a copy
  // cycle and the next beat is a record beat of a written record. Cycle c is
  // then in the shadow of that copy cycle. Otherwise ro_tvalid must be low.
  int copied = 0;  // beats of the events copied by this cycle, since reset
  int copied_d1 = 0;
  int copied_d2 = 0;
  bit copy_now;
  bit copy_d1 = 1'b0;
  bit copy_d2 = 1'b0;
  int sent = 0;  // beats transferred since reset before this cycle
  bit measure = 1'b0;
  int rate_cycles[1:3] = '{0, 0, 0};  // ro_tready high and a copied beat waiting
  int rate_beats[1:3] = '{0, 0, 0};
  int rate_excused[1:3] = '{0, 0, 0};  // of those, cycles a copy may cost
  int rate_events[1:3] = '{0, 0, 0};

  task automatic reset_rate();
    copy_done_at.delete();
    copy_beats.delete();
    copy_cycle_at.delete();
    copied = 0;
    copied_d1 = 0;
    copied_d2 = 0;
    copy_d1 = 1'b0;
    copy_d2 = 1'b0;
    sent = 0;
  endtask

  task automatic check_rate();
    bit waiting;
    bit excused;
    while (copy_done_at.size() != 0 && copy_done_at[0] <= cycle) begin
      void'(copy_done_at.pop_front());
      copied += copy_beats.pop_front();
    end
    copy_now = copy_cycle_at.exists(cycle);
    if (copy_now) copy_cycle_at.delete(cycle);
    waiting = copied_d2 > sent;
    excused = copy_d2 && expected.size() != 0 && expected[0].mem;
    if (waiting && !excused && ro_tvalid !== 1'b1) begin
      error($sformatf("no beat offered with %0d copied beats two cycles ago and %0d sent",
                      copied_d2, sent));
    end
    if (!waiting && ro_tvalid !== 1'b0) begin
      error($sformatf("beat offered with %0d copied beats two cycles ago and %0d sent", copied_d2,
                      sent));
    end
    if (measure && waiting && ro_tready) begin
      rate_cycles[expected[0].window]++;
      if (ro_tvalid) rate_beats[expected[0].window]++;
      if (excused) rate_excused[expected[0].window]++;
      if (ro_tvalid && ro_tlast) rate_events[expected[0].window]++;
    end
    copied_d2 = copied_d1;
    copied_d1 = copied;
    copy_d2 = copy_d1;
    copy_d1 = copy_now;
  endtask

  // A refusal reaches L1_OVF two cycles after its port sample, and a write
  // clears it one cycle after the access.
  task automatic check_live_read(input logic [9:0] addr, input logic [31:0] rdata,
                                 input bit busy_now);
    logic [31:0] want;
    case (addr)
      REG_STATUS: want = {26'd0, cur_xing() >= FILL_XINGS, busy_now, 4'(stored)};
      REG_EVCNT: want = 32'(evcnt);
      REG_OVF: want = ovf_write_d1 ? 32'd0 : 32'(ovf_d1);
      default: return;
    endcase
    live_reads++;
    if (rdata !== want) begin
      error($sformatf("register %0d read %h in traffic, expected %h", addr, rdata, want));
    end
  endtask

  initial forever begin
    bit ovf_write;
    bit sticky_clear;
    bit busy_expect;
    beat_t b;
    @(negedge clk);
    cycle++;
    if (cycle > MAX_CYCLES) begin
      error("watchdog");
      finish();
    end

    // timing unit
    if (!rst_n) begin
      run_cycle = -1;
      timing_on = 1'b0;
      tim_run = 1'b0;
      tim_phase = '0;
    end else if (timing_on) begin
      tim_run = 1'b1;
      if (cycle >= run_start) begin
        run_cycle = cycle - run_start;
        tim_phase = 4'(run_cycle % XING);
      end else begin
        tim_phase = 4'(XING - (run_start - cycle));
      end
    end
    tim_strobe = tim_run && run_cycle >= 0 && (run_cycle % XING == 0);
    tim_last = tim_run && (tim_phase == 4'd10);
    tim_bc = 12'(bc_of((run_cycle < 0) ? 0 : cur_xing()));
    drive_trigger();

    // TTC pulses of the timing unit, one cycle after the port
    tim_l1a = rst_n && port_l1a;
    tim_ecr = rst_n && port_ecr;

    // readout output of this cycle
    if (!rst_n) begin
      if (ro_tvalid !== 1'b0) error("ro_tvalid in reset");
      if (busy !== 1'b1) error("busy low in reset");
      held = 1'b0;
      reset_rate();
    end else begin
      check_rate();
      if (held && (ro_tvalid !== 1'b1 || ro_tdata !== held_data || ro_tlast !== held_last)) begin
        error("beat changed while it waited");
      end
      busy_expect = (stored_prev >= thr_prev) || !filled_prev;
      if (busy !== busy_expect) begin
        error($sformatf("busy %0b, expected %0b (stored %0d)", busy, busy_expect, stored_prev));
      end
    end

    // stored events of this cycle
    stored = stored + accepted_prev - last_prev;
    accepted_prev = 0;
    last_prev = 0;
    stored_prev = stored;
    thr_prev = cfg_thr;
    filled_prev = cur_xing() >= FILL_XINGS;

    // crossing values for L1As
    if (tim_strobe) begin
      act_latency = cfg_latency;
      act_window = cfg_window;
    end

    // port pulses of this cycle
    port_l1a = 1'b0;
    port_ecr = 1'b0;
    if (rst_n && !quiet) begin
      if (run_cycle >= 0 && tim_phase == 4'(l1a_cycle)) begin
        if (l1a_every || $urandom_range(999) < l1a_permille) port_l1a = 1'b1;
      end else if (l1a_double && $urandom_range(99) < 3) begin
        port_l1a = 1'b1;
      end
      if ($urandom_range(999) < ecr_permille) port_ecr = 1'b1;
    end else if (first_after_reset) begin
      port_l1a = 1'b1;
    end
    if (rst_n && (cycle <= l1a_burst_end || l1a_at.exists(cycle))) port_l1a = 1'b1;

    if (tim_last) l1a_cycle = $urandom_range(10);

    // ready with long stalls
    if (stall_left > 0) begin
      stall_left--;
      ro_tready = 1'b0;
    end else if ($urandom_range(999) < stall_permille) begin
      stall_left = $urandom_range(stall_max);
      ro_tready = 1'b0;
    end else begin
      ro_tready = $urandom_range(999) < ready_permille;
    end

    // register access
    rbus_l1_wr = 1'b0;
    ovf_write = 1'b0;
    sticky_clear = 1'b0;
    if (reg_pending && rst_n) begin
      rbus_addr = reg_addr;
      rbus_wdata = reg_wdata;
      rbus_wmask = reg_wmask;
      rbus_l1_wr = reg_write;
      ovf_write = reg_write && reg_addr == REG_OVF && reg_wmask != 0;
      sticky_clear = reg_write && reg_addr == REG_STICKY && reg_wdata[0] && reg_wmask[0];
    end else begin
      rbus_addr = 10'($urandom_range(7));
      rbus_wdata = $urandom;
      rbus_wmask = $urandom;
    end
    #1;
    if (reg_pending && rst_n) begin
      reg_rdata = rbus_l1_rdata;
      reg_refused = rbus_l1_refuse;
      reg_pending = 1'b0;
      reg_done = 1'b1;
      if (!reg_write) check_live_read(reg_addr, rbus_l1_rdata, busy_expect);
      if (reg_write && reg_addr == REG_CFG && !rbus_l1_refuse) begin
        cfg_latency = merge_field(cfg_latency, 0, 7);
        cfg_window = merge_field(cfg_window, 8, 2);
        cfg_thr = merge_field(cfg_thr, 12, 3);
      end
    end else if (rbus_l1_refuse !== 1'b0) begin
      error("refuse without a write");
    end
    ovf_d1 = ovf;
    ovf_write_d1 = ovf_write;
    if (rst_n) model_ttc(ovf_write, sticky_clear);
    if (rst_n && sticky == sticky_d1 && sticky == sticky_d2 && l1_irq !== sticky) begin
      error("l1_irq differs from L1_STICKY.OVERFLOW");
    end
    sticky_d2 = sticky_d1;
    sticky_d1 = sticky;
    first_after_reset = 1'b0;

    // transfer at the next edge
    if (rst_n && ro_tvalid && ro_tready) begin
      if (expected.size() == 0) begin
        error($sformatf("unexpected beat %h", ro_tdata));
      end else begin
        b = expected.pop_front();
        if (ro_tdata !== b.data || ro_tlast !== b.last) begin
          error($sformatf("beat %h last %0b, expected %h last %0b", ro_tdata, ro_tlast, b.data,
                          b.last));
        end
        beats_out++;
        sent++;
        if (b.last) begin
          events_out++;
          last_prev = 1;
        end
      end
    end
    held = rst_n && ro_tvalid && !ro_tready;
    held_data = ro_tdata;
    held_last = ro_tlast;
  end

  // SEQUENCE
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic start_timing();
    run_start = cycle + 1 + $urandom_range(10);
    timing_on = 1'b1;
  endtask

  function automatic int xing_cycle(input int xing, input int phase);
    return run_start + xing * XING + phase;
  endfunction

  task automatic reset_model();
    expected.delete();
    stored = 0;
    stored_prev = 0;
    accepted_prev = 0;
    last_prev = 0;
    evcnt = 0;
    lost = 1'b0;
    ovf = 0;
    sticky = 1'b0;
    sticky_d1 = 1'b0;
    sticky_d2 = 1'b0;
    seen_xing = -1;
    cfg_latency = 100;
    cfg_window = 1;
    cfg_thr = 6;
    act_latency = 100;
    act_window = 1;
    thr_prev = 6;
    filled_prev = 1'b0;
    reset_rate();
  endtask

  // STATUS, EVCNT or OVF, checked against the model in the cycle of the read
  task automatic poll();
    logic [9:0] addrs[3] = '{REG_STATUS, REG_EVCNT, REG_OVF};
    logic [31:0] rdata;
    bit refused;
    reg_access(1'b0, addrs[$urandom_range(2)], '0, '0, rdata, refused);
  endtask

  task automatic traffic(input int cycles);
    int stop = cycle + cycles;
    while (cycle < stop) begin
      poll();
      wait_cycles($urandom_range(4));
    end
  endtask

  task automatic drain(input int limit);
    int n = 0;
    while ((expected.size() != 0 || stored != 0) && n < limit) begin
      if (n % 4 == 0) poll();
      else @(posedge clk);
      n++;
    end
    if (expected.size() != 0) error($sformatf("%0d beats never left", expected.size()));
  endtask

  task automatic check_status();
    wait_cycles(3);
    check_reg(REG_OVF, 32'(ovf), "L1_OVF");
    check_reg(REG_STICKY, {31'd0, sticky}, "L1_STICKY");
    check_reg(REG_EVCNT, 32'(evcnt), "L1_EVCNT");
    check_reg(REG_CFG, 32'(cfg_latency) | (32'(cfg_window) << 8) | (32'(cfg_thr) << 12),
              "L1_CFG");
  endtask

  // One traffic segment: window, latency, threshold, rates and stalls
  task automatic segment(input int window, input int latency, input int thr, input int l1a_pm,
                         input bit every, input int ready_pm, input int stall_pm,
                         input int stall_len, input int ecr_pm, input int crossings);
    quiet = 1'b1;
    wait_cycles(2);
    write_cfg(latency, window, thr, 1'b1);
    l1a_permille = l1a_pm;
    l1a_every = every;
    ready_permille = ready_pm;
    stall_permille = stall_pm;
    stall_max = stall_len;
    ecr_permille = ecr_pm;
    quiet = 1'b0;
    traffic(crossings * XING);
    quiet = 1'b1;
    ready_permille = 1000;
    stall_permille = 0;
    drain(200000);
    check_status();
  endtask

  initial begin
    logic [31:0] rdata;
    bit refused;
    void'($urandom(SEED));
    orbit = 200 + $urandom_range(3364);
    bc_load = $urandom_range(orbit - 1);
    trig_age = $urandom_range(orbit - 1);
    cfg_orbit_len = 12'(orbit);
    cfg_trig_age = 12'(trig_age);
    quiet = 1'b1;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(3);

    // RESET VALUES AND REFUSED WRITES
    check_reg(REG_CFG, 32'h0000_6164, "L1_CFG reset");
    check_reg(REG_STATUS, 32'h0000_0010, "L1_STATUS reset");
    write_cfg(0, 1, 6, 1'b0);
    write_cfg(1, 1, 6, 1'b0);
    write_cfg(3, 3, 6, 1'b0);
    write_cfg(10, 0, 6, 1'b0);
    write_cfg(10, 2, 0, 1'b0);
    write_cfg(2, 1, 7, 1'b1);
    write_cfg(127, 3, 1, 1'b1);
    reg_access(1'b1, REG_CFG, 32'h0000_0200, 32'h0000_0F00, rdata, refused);
    if (refused) error("masked L1_CFG write refused");
    check_reg(REG_CFG, 32'h0000_127F, "L1_CFG after a masked write");

    // L1As WHILE THE TIMING UNIT IS STOPPED
    l1a_burst_end = cycle + 100;
    wait_cycles(110);
    check_reg(REG_EVCNT, 32'd0, "L1_EVCNT after L1As with the timing unit stopped");
    check_reg(REG_STATUS, 32'h0000_0010, "L1_STATUS after L1As with the timing unit stopped");

    // L1As FROM THE FIRST BCR TO THE FIRST STROBE
    // Every port cycle up to the first cycle of crossing 0 carries an L1A,
    // so exactly one is taken, the one in crossing 0.
    run_start = cycle + 11;
    timing_on = 1'b1;
    l1a_burst_end = run_start;
    wait_cycles(15);
    check_reg(REG_EVCNT, 32'd1, "L1_EVCNT after L1As up to crossing 0");

    // FIRST CROSSINGS: unwritten records, busy until FILLED
    segment(3, 127, 7, 300, 1'b0, 1000, 0, 0, 0, 40);
    segment(1, 2, 3, 1000, 1'b1, 1000, 0, 0, 0, 100);
    wait_cycles(XING * 10);

    // WINDOW AND LATENCY AT BOTH ENDS
    for (int w = 1; w <= 3; w++) begin
      segment(w, w + 1, 7, 400, 1'b0, 900, 0, 0, 0, 60);
      segment(w, 127, 7, 400, 1'b0, 900, 0, 0, 0, 60);
      segment(w, $urandom_range(126 - w) + w + 1, $urandom_range(6) + 1, 1000, 1'b1, 1000, 0, 0, 0,
              40);
    end

    // READOUT RATE WITH ro_tready HIGH
    // An L1A in every crossing keeps the stream busy and the copies falling
    // inside events, and a sparse rate leaves the stream idle between events.
    measure = 1'b1;
    for (int w = 1; w <= 3; w++) begin
      segment(w, $urandom_range(126 - w) + w + 1, 7, 1000, 1'b1, 1000, 0, 0, 0, 200);
      segment(w, $urandom_range(126 - w) + w + 1, 7, 150, 1'b0, 1000, 0, 0, 0, 400);
    end
    measure = 1'b0;

    // FURTHER L1As IN ONE CROSSING
    // Cycles 0, 5 and 10 of one crossing give one event. Cycle 10 and the
    // next cycle 0 give two.
    begin
      int first;
      int t;
      first = evcnt;
      t = cur_xing() + 2;
      l1a_at[xing_cycle(t, 0)] = 1'b1;
      l1a_at[xing_cycle(t, 5)] = 1'b1;
      l1a_at[xing_cycle(t, 10)] = 1'b1;
      wait_cycles(4 * XING);
      check_reg(REG_EVCNT, 32'(first + 1), "L1_EVCNT after three L1As in one crossing");
      t = cur_xing() + 2;
      l1a_at[xing_cycle(t, 10)] = 1'b1;
      l1a_at[xing_cycle(t + 1, 0)] = 1'b1;
      wait_cycles(4 * XING);
      check_reg(REG_EVCNT, 32'(first + 3), "L1_EVCNT after L1As in two crossings");
      l1a_at.delete();
      drain(200000);
      check_status();
    end

    // L1_OVF WRITE AND A REFUSAL IN ONE CYCLE
    // The derandomizer is filled with the stream stopped, then the write and
    // the L1A are placed in the same port cycle.
    ready_permille = 0;
    l1a_every = 1'b1;
    quiet = 1'b0;
    wait_cycles(10 * XING);
    quiet = 1'b1;
    l1a_every = 1'b0;
    wait_cycles(2 * XING);
    if (stored != 8) error($sformatf("%0d events stored before the L1_OVF case", stored));
    l1a_at[cycle+1] = 1'b1;
    reg_access(1'b1, REG_OVF, 32'd0, 32'd1, rdata, refused);
    wait_cycles(2 * XING);
    check_reg(REG_OVF, 32'd0, "L1_OVF after a write met a refusal");
    l1a_at[cycle+1] = 1'b1;
    wait_cycles(2 * XING);
    check_reg(REG_OVF, 32'd1, "L1_OVF after a refusal alone");
    check_reg(REG_STICKY, 32'd1, "L1_STICKY after refusals");
    l1a_at.delete();
    ready_permille = 1000;
    drain(200000);
    check_status();

    // OVERFLOW, STALLS AND ECR
    segment(3, 50, 4, 1000, 1'b1, 300, 20, 400, 0, 200);
    reg_access(1'b1, REG_STICKY, 32'd1, 32'd1, rdata, refused);
    sticky = 1'b0;
    reg_access(1'b1, REG_OVF, 32'd0, 32'h0000_0001, rdata, refused);
    ovf = 0;
    check_status();
    segment(2, 9, 2, 700, 1'b0, 500, 30, 1000, 20, 200);
    l1a_double = 1'b1;
    segment(1, 20, 7, 600, 1'b0, 800, 5, 100, 5, 150);
    l1a_double = 1'b0;
    segment(3, 4, 1, 1000, 1'b1, 0, 0, 0, 0, 12);

    // RESET IN MID-READOUT
    for (int r = 0; r < 3; r++) begin
      ready_permille = 200;
      l1a_every = 1'b1;
      quiet = 1'b0;
      wait_cycles(XING * 20 + $urandom_range(30));
      @(negedge clk);
      #10;
      rst_n = 1'b0;
      quiet = 1'b1;
      reset_model();
      wait_cycles(3);
      @(negedge clk);
      #10;
      rst_n = 1'b1;
      first_after_reset = 1'b1;  // L1A in the first cycle, ignored
      reg_access(1'b1, REG_CFG, 32'h0000_3205, '1, rdata, refused);
      if (refused) error("L1_CFG write after reset refused");
      cfg_latency = 5;
      cfg_window = 2;
      cfg_thr = 3;
      check_reg(REG_CFG, 32'h0000_3205, "L1_CFG after reset");
      check_reg(REG_EVCNT, 32'd0, "L1_EVCNT after reset");
      if (ro_tvalid) error("ro_tvalid after reset without an event");
      start_timing();
      segment(2, 5, 3, 500, 1'b0, 700, 10, 200, 0, 160);
    end

    finish();
  end

endmodule
