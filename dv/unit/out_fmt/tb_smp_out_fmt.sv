`timescale 1ps / 1fs
module tb_smp_out_fmt #(
    parameter int NUM_BARREL = 32,
    parameter int NUM_ENDCAP = 72,
    parameter int SEED = 1
);

  localparam int NL = NUM_BARREL + NUM_ENDCAP;
  localparam int NCAND = 2 * NUM_BARREL + 4 * NUM_ENDCAP;
  localparam int IDX_W = (NCAND > 256) ? 9 : (NCAND > 128) ? 8 : (NCAND > 64) ? 7 : 6;
  localparam int REC_W = 17 + IDX_W;
  localparam int TX_START = (NUM_BARREL == 32) ? 22 : 18;
  localparam int SLICE_START = (NUM_BARREL == 32) ? 1 : 2;
  localparam int SORT_DONE = TX_START - 1;  // first cycle of the sorter result
  localparam int MULT_DONE = SLICE_START + 5;  // first cycle of the multiplicities
  localparam int XCH_DONE = 4;  // first cycle of the exchange-used bits
  localparam int PLAY_FIRST = 4;  // the playback bit holds from cycle 4 to 10
  localparam int XING = 11;
  localparam int MAX_XINGS = 256;
  localparam int MAX_CYCLES = 20000;
  localparam string NAME = (NUM_BARREL == 32) ? "out_fmt large" : "out_fmt small";

  logic clk;
  // The bound checker also samples the reset in its disable clauses.
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n = 1'b0;
  /* verilator lint_on SYNCASYNCNET */
  logic tim_run = 1'b0;
  logic tim_strobe = 1'b0;
  logic [3:0] tim_phase = '0;
  logic [11:0] tim_bc = '0;
  logic [11:0] cfg_trig_age = '0;
  logic [11:0] cfg_orbit_len = 12'd3564;
  logic [16*REC_W-1:0] srt_top_rec_q = '0;
  logic [44:0] mlt_count_q = '0;
  logic [NL-1:0] dec_used_q = '0;
  logic [1:0] xch_used = '0;
  logic spy_playback = 1'b0;
  wire [63:0] tx0_data;
  wire tx0_sof;
  wire [63:0] tx1_data;
  wire tx1_sof;

  initial begin
    clk = 1'b0;
    forever #1136 clk = ~clk;
  end

  smp_out_fmt #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP)
  ) u_dut (
      .clk_sys      (clk),
      .rst_sys_n    (rst_n),
      .tim_run      (tim_run),
      .tim_strobe   (tim_strobe),
      .tim_phase    (tim_phase),
      .tim_bc       (tim_bc),
      .cfg_trig_age (cfg_trig_age),
      .cfg_orbit_len(cfg_orbit_len),
      .srt_top_rec_q(srt_top_rec_q),
      .mlt_count_q  (mlt_count_q),
      .dec_used_q   (dec_used_q),
      .xch_used     (xch_used),
      .spy_playback (spy_playback),
      .tx0_data     (tx0_data),
      .tx0_sof      (tx0_sof),
      .tx1_data     (tx1_data),
      .tx1_sof      (tx1_sof)
  );

  bind smp_out_fmt smp_out_fmt_chk #(
      .TX_START(SMP_TX_START),
      .NL      (SMP_NL),
      .NCAND   (SMP_NCAND)
  ) u_out_fmt_chk (.*);

  // CROSSING DATA
  logic [16*REC_W-1:0] xing_recs[MAX_XINGS];
  logic [44:0] xing_mult[MAX_XINGS];
  logic [NL-1:0] xing_used[MAX_XINGS];
  logic [11:0] xing_bc[MAX_XINGS];
  logic [1:0] xing_xch[MAX_XINGS];  // {upper, lower}
  logic xing_play[MAX_XINGS];
  int cycle = 0;
  int frames_checked = 0;
  int not_iso_checked = 0;  // candidate fields checked with NOT_ISO set
  int words_checked = 0;
  int wraps_seen = 0;
  int xch_seen[4] = '{default: 0};  // frames with each value of the exchange-used bits
  int play_seen[2] = '{default: 0};  // frames with each value of the playback bit
  string step_name = "reset";

  task automatic fail(input string reason);
    $display("FAIL: %s %s (%s)", NAME, reason, step_name);
    $fatal(1);
  endtask

  initial begin
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > MAX_CYCLES) fail("watchdog");
    end
  end

  // REFERENCE
  // Integer arguments index small arrays, so most of their bits are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [7:0] crc8(input logic [7:0] crc, input logic [7:0] data);
    logic [7:0] c;
    c = crc ^ data;
    for (int i = 0; i < 8; i++) c = c[7] ? ((c << 1) ^ 8'h07) : (c << 1);
    return c;
  endfunction

  function automatic logic [7:0] frame_crc(input logic [63:0] words[11]);
    logic [7:0] c;
    c = 8'h00;
    for (int w = 0; w < 10; w++) for (int b = 0; b < 8; b++) c = crc8(c, words[w][8*b+:8]);
    return c;
  endfunction

  function automatic logic [31:0] cand_field(input logic [REC_W-1:0] rec);
    logic [3:0] pt;
    logic [8:0] index;
    pt = rec[REC_W-1-:4];
    index = '0;
    index[IDX_W-1:0] = ~rec[13+:IDX_W];
    if (pt == 0) return '0;
    return {6'd0, rec[12], index, rec[11:8], pt, rec[7:0]};
  endfunction

  function automatic logic [11:0] frame_bcid(input int x);
    int bcid;
    bcid = (int'(xing_bc[x]) - int'(cfg_trig_age)) % int'(cfg_orbit_len);
    if (bcid < 0) bcid += int'(cfg_orbit_len);
    return 12'(bcid);
  endfunction

  task automatic expected_frames(input int x, output logic [63:0] tx0[11],
                                 output logic [63:0] tx1[11]);
    int count;
    logic [127:0] used;
    count = 0;
    for (int p = 0; p < 16; p++) if (cand_field(xing_recs[x][REC_W*p+:REC_W]) != 0) count++;
    for (int w = 0; w < 8; w++) begin
      tx0[w] = {cand_field(xing_recs[x][REC_W*(2*w+1)+:REC_W]),
                cand_field(xing_recs[x][REC_W*2*w+:REC_W])};
    end
    tx0[8] = {47'd0, 5'(count), frame_bcid(x)};
    tx0[9] = '0;
    tx0[10] = {56'd0, frame_crc(tx0)};
    used = 128'(xing_used[x]);
    tx1[0] = {frame_bcid(x), 4'd0, xing_play[x], xing_xch[x][1], xing_xch[x][0], xing_mult[x]};
    tx1[1] = used[63:0];
    tx1[2] = used[127:64];
    for (int w = 3; w < 10; w++) tx1[w] = '0;
    tx1[10] = {56'd0, frame_crc(tx1)};
  endtask

  /* verilator lint_on UNUSEDSIGNAL */

  // STIMULUS
  // Each input shows a crossing's value in the window the producing unit
  // keeps it, and noise before the first such window.
  function automatic logic [16*REC_W-1:0] random_recs();
    logic [16*REC_W-1:0] recs;
    logic [3:0] pt;
    logic [IDX_W-1:0] index;
    int filled;
    filled = $urandom_range(3) == 0 ? 16 : $urandom_range(16);
    recs = '0;
    for (int p = 0; p < filled; p++) begin
      pt = 4'($urandom_range(14) + 1);
      index = IDX_W'($urandom_range(NCAND - 1));
      recs[REC_W*p+:REC_W] = {pt, ~index, 1'($urandom), 4'($urandom), 8'($urandom)};
    end
    if ($urandom_range(7) == 0) begin
      // A hole in the list. The sorter never makes one, but the count is of
      // non-empty positions.
      recs[REC_W*$urandom_range(15)+:REC_W] = '0;
    end
    return recs;
  endfunction

  task automatic plan_crossings(input int bcr_in_64);
    xing_bc[0] = 12'($urandom_range(int'(cfg_orbit_len) - 1));
    for (int x = 0; x < MAX_XINGS; x++) begin
      xing_recs[x] = random_recs();
      xing_mult[x] = 45'({$urandom, $urandom});
      xing_used[x] = NL'({$urandom, $urandom, $urandom, $urandom});
      xing_xch[x] = 2'($urandom);
      xing_play[x] = 1'($urandom);
      if (x > 0) begin
        xing_bc[x] = (xing_bc[x-1] + 1 == cfg_orbit_len) ? 12'd0 : xing_bc[x-1] + 1;
        if ($urandom_range(63) < bcr_in_64) xing_bc[x] = 12'($urandom_range(int'(cfg_orbit_len) - 1));
      end
      if (int'(xing_bc[x]) < int'(cfg_trig_age)) wraps_seen++;
    end
  endtask

  task automatic noise();
    srt_top_rec_q = {16{REC_W'({$urandom, $urandom})}};
    mlt_count_q = 45'({$urandom, $urandom});
    dec_used_q = NL'({$urandom, $urandom, $urandom, $urandom});
    xch_used = 2'($urandom);
    spy_playback = 1'($urandom);
    tim_bc = 12'($urandom);
  endtask

  task automatic check_idle(input string where);
    if (tx0_data !== '0 || tx1_data !== '0 || tx0_sof !== 1'b0 || tx1_sof !== 1'b0) begin
      fail($sformatf("%s: output not idle, tx0 %h sof %b, tx1 %h sof %b", where, tx0_data,
                     tx0_sof, tx1_data, tx1_sof));
    end
  endtask

  // Cycle t counts from the first strobe. Inputs are driven 200 ps after the
  // edge that starts the cycle and the outputs are checked 100 ps later.
  task automatic drive_cycle(input int t);
    tim_run = 1'b1;
    tim_phase = 4'(t % XING);
    tim_strobe = (t % XING) == 0;
    tim_bc = xing_bc[t/XING];
    srt_top_rec_q = (t >= SORT_DONE) ? xing_recs[(t-SORT_DONE)/XING] : {16{REC_W'($urandom)}};
    mlt_count_q = (t >= MULT_DONE) ? xing_mult[(t-MULT_DONE)/XING] : 45'({$urandom, $urandom});
    dec_used_q = (t >= 2) ? xing_used[(t-2)/XING] : NL'({$urandom, $urandom, $urandom, $urandom});
    xch_used = (t >= XCH_DONE) ? xing_xch[(t-XCH_DONE)/XING] : 2'($urandom);
    spy_playback = ((t % XING) >= PLAY_FIRST) ? xing_play[t/XING] : 1'($urandom);
  endtask

  task automatic check_cycle(input int t);
    logic [63:0] tx0[11];
    logic [63:0] tx1[11];
    int x, w;
    if (t < TX_START) begin
      check_idle($sformatf("cycle %0d after the first strobe", t));
      return;
    end
    x = (t - TX_START) / XING;
    w = (t - TX_START) % XING;
    expected_frames(x, tx0, tx1);
    words_checked++;
    if (w == 0) frames_checked++;
    if (w == 0) xch_seen[xing_xch[x]]++;
    if (w == 0) play_seen[xing_play[x]]++;
    if (tx0_sof !== (w == 0) || tx1_sof !== (w == 0)) begin
      fail($sformatf("crossing %0d word %0d: sof %b %b", x, w, tx0_sof, tx1_sof));
    end
    if (tx0_data !== tx0[w]) begin
      fail($sformatf("crossing %0d TX0 word %0d: %h, expected %h", x, w, tx0_data, tx0[w]));
    end
    if (w < 8) not_iso_checked += int'(tx0[w][25]) + int'(tx0[w][57]);
    if (tx1_data !== tx1[w]) begin
      fail($sformatf("crossing %0d TX1 word %0d: %h, expected %h", x, w, tx1_data, tx1[w]));
    end
  endtask

  // Stopped for some cycles, then running. A reset may cut the run short at
  // a given cycle.
  task automatic run(input int idle_cycles, input int run_cycles, input int reset_at = -1);
    logic [129:0] held;
    tim_run = 1'b0;
    tim_strobe = 1'b0;
    tim_phase = 4'd0;
    for (int i = 0; i < idle_cycles; i++) begin
      noise();
      #100;
      check_idle("stopped");
      @(posedge clk);
      #200;
    end
    for (int t = 0; t < run_cycles; t++) begin
      // The ports come from flops, so new inputs must not reach them before the next edge.
      held = {tx0_data, tx0_sof, tx1_data, tx1_sof};
      drive_cycle(t);
      #100;
      if ({tx0_data, tx0_sof, tx1_data, tx1_sof} !== held) begin
        fail($sformatf("cycle %0d: outputs changed between clock edges", t));
      end
      if (t == reset_at) begin
        rst_n = 1'b0;
        #10;
        check_idle("reset asserted");
        return;
      end
      check_cycle(t);
      @(posedge clk);
      #200;
    end
  endtask

  task automatic reset_for(input int cycles);
    rst_n = 1'b0;
    tim_run = 1'b0;
    tim_strobe = 1'b0;
    tim_phase = 4'd0;
    for (int i = 0; i < cycles; i++) begin
      noise();
      @(posedge clk);
      #100;
      check_idle("in reset");
      #100;
    end
    rst_n = 1'b1;
  endtask

  initial begin
    logic [7:0] c;
    string check_string;
    void'($urandom(SEED));

    // REFERENCE CRC
    c = 8'h00;
    check_string = "123456789";
    for (int i = 0; i < check_string.len(); i++) c = crc8(c, check_string[i]);
    if (c != 8'hF4) fail($sformatf("reference CRC of 123456789 is %h", c));

    reset_for(4);
    @(posedge clk);
    #200;

    // DEFAULT ORBIT, FRAME AGE ZERO
    step_name = "orbit 3564";
    plan_crossings(1);
    run(17, (MAX_XINGS - 4) * XING);

    // RESET IN MID-FRAME
    // The outputs go to zero at once and stay there until TX_START cycles
    // after the next first strobe.
    step_name = "reset in a frame";
    reset_for(2);
    cfg_orbit_len = 12'd37;
    cfg_trig_age = 12'd5;
    plan_crossings(4);
    run(3, 40 * XING, TX_START + 3 * XING + 4);
    reset_for(5);
    @(posedge clk);
    #200;

    // SHORT ORBIT AND A FRAME AGE
    // BCIDs wrap below zero and at the orbit end, and BCRs jump the counter.
    step_name = "short orbit";
    plan_crossings(6);
    run(1, (MAX_XINGS - 4) * XING);

    // STROBE IN THE FIRST CYCLE AFTER RESET
    step_name = "strobe right after reset";
    reset_for(3);
    cfg_orbit_len = 12'd3564;
    cfg_trig_age = 12'd3563;
    plan_crossings(0);
    run(0, 20 * XING);

    if (wraps_seen == 0) fail("no BCID below the frame age");
    if (not_iso_checked == 0) fail("no candidate field with NOT_ISO set");
    foreach (xch_seen[v]) begin
      if (xch_seen[v] == 0) fail($sformatf("no frame with exchange-used bits %0d", v));
    end
    foreach (play_seen[v]) begin
      if (play_seen[v] == 0) fail($sformatf("no frame with playback bit %0d", v));
    end
    $display("%s: %0d frames, %0d words checked, %0d fields with NOT_ISO", NAME, frames_checked,
             words_checked, not_iso_checked);
    $display("PASS: %s", NAME);
    $finish(0);
  end

endmodule
