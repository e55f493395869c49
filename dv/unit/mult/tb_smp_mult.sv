`timescale 1ps / 1fs
module tb_smp_mult #(
    parameter int NUM_BARREL = 32,
    parameter int NUM_ENDCAP = 72,
    parameter int SEED = 1
);

  localparam int NCAND = 2 * NUM_BARREL + 4 * NUM_ENDCAP;
  localparam int KPS = NCAND / 4;
  localparam int IDX_W = (NCAND > 256) ? 9 : (NCAND > 128) ? 8 : (NCAND > 64) ? 7 : 6;
  localparam int REC_W = 17 + IDX_W;
  localparam int PT_LSB = 13 + IDX_W;
  localparam int SLICE_START = (NUM_BARREL == 32) ? 1 : 2;  // cycle of the slice 0 keys
  localparam int FIRST = SLICE_START + 1;  // slice 0 on the bus
  localparam int RANDOM_XINGS = 300;
  localparam int MAX_CYCLES = 12000;
  localparam string NAME = (NUM_BARREL == 32) ? "mult large" : "mult small";

  logic clk;
  logic rst_n = 1'b0;
  logic [3:0] tim_phase = '0;
  logic tim_run = 1'b0;
  logic [KPS*REC_W-1:0] dec_slice_rec_q = '0;
  wire [44:0] mlt_count_q;

  initial begin
    clk = 1'b0;
    forever #1136 clk = ~clk;
  end

  smp_mult #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP)
  ) u_dut (
      .clk_sys        (clk),
      .rst_sys_n      (rst_n),
      .tim_phase      (tim_phase),
      .tim_run        (tim_run),
      .dec_slice_rec_q(dec_slice_rec_q),
      .mlt_count_q    (mlt_count_q)
  );

  // Records of the crossing being presented, by slice and position.
  logic [3:0] pt[4][KPS];
  logic [44:0] want_prev;
  logic [44:0] want_now;
  bit prev_valid = 1'b0;
  int cycle = 0;
  int windows_checked = 0;
  int saturated_seen = 0;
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
  function automatic logic [44:0] expected();
    logic [44:0] counts;
    int n;
    counts = '0;
    for (int k = 1; k <= 15; k++) begin
      n = 0;
      for (int s = 0; s < 4; s++) foreach (pt[s][p]) if (int'(pt[s][p]) >= k) n++;
      counts[3*(k-1)+:3] = (n > 7) ? 3'd7 : 3'(n);
    end
    return counts;
  endfunction

  // A record carries its pT at the top and random other fields. Invalid
  // records are all zero, as the decoder makes them.
  function automatic logic [KPS*REC_W-1:0] slice_bus(int s);
    logic [KPS*REC_W-1:0] bus;
    logic [REC_W-1:0] rec;
    for (int p = 0; p < KPS; p++) begin
      rec = REC_W'({$urandom, $urandom});
      rec[PT_LSB+:4] = pt[s][p];
      bus[REC_W*p+:REC_W] = (pt[s][p] == 0) ? '0 : rec;
    end
    return bus;
  endfunction

  function automatic logic [KPS*REC_W-1:0] noise();
    logic [KPS*REC_W-1:0] bus;
    for (int p = 0; p < KPS; p++) bus[REC_W*p+:REC_W] = REC_W'({$urandom, $urandom});
    return bus;
  endfunction

  task automatic step();
    @(posedge clk);
    #200;
  endtask

  task automatic check(input logic [44:0] want, input int at);
    if (mlt_count_q !== want) begin
      fail($sformatf("cycle %0d: counts %h, expected %h", at, mlt_count_q, want));
    end
  endtask

  // One crossing. Slice k is on the bus in cycle SLICE_START + 1 + k and
  // noise in every other cycle. The counts of the previous crossing must hold
  // up to cycle SLICE_START + 4, and this crossing's from the cycle after.
  task automatic crossing();
    want_now = expected();
    if (want_now == {15{3'd7}}) saturated_seen++;
    for (int phase = 0; phase < 11; phase++) begin
      step();
      tim_phase = phase[3:0];
      dec_slice_rec_q = (phase >= FIRST && phase < FIRST + 4) ? slice_bus(phase - FIRST) : noise();
      #10;
      if (phase < FIRST + 4 && prev_valid) check(want_prev, phase + 11);
      if (phase >= FIRST + 4) check(want_now, phase);
    end
    windows_checked++;
    want_prev = want_now;
    prev_valid = 1'b1;
  endtask

  task automatic clear();
    for (int s = 0; s < 4; s++) foreach (pt[s][p]) pt[s][p] = 4'd0;
  endtask

  // Places n candidates of the given pT, spread over the slices.
  task automatic place(input int n, input logic [3:0] value);
    int s, p;
    for (int i = 0; i < n; i++) begin
      do begin
        s = $urandom_range(3);
        p = $urandom_range(KPS - 1);
      end while (pt[s][p] != 0);
      pt[s][p] = value;
    end
  endtask

  /* verilator lint_on UNUSEDSIGNAL */

  initial begin
    void'($urandom(SEED));
    repeat (3) @(posedge clk);
    #200;
    rst_n = 1'b1;
    step();
    tim_run = 1'b1;

    step_name = "empty";
    clear();
    crossing();
    crossing();

    step_name = "all valid";
    for (int s = 0; s < 4; s++) foreach (pt[s][p]) pt[s][p] = 4'd15;
    crossing();
    for (int s = 0; s < 4; s++) foreach (pt[s][p]) pt[s][p] = 4'($urandom_range(14) + 1);
    crossing();

    // SATURATION AT EACH THRESHOLD
    // Six, seven and eight candidates at pT k, plus some below k.
    for (int k = 1; k <= 15; k++) begin
      for (int n = 6; n <= 8; n++) begin
        step_name = $sformatf("%0d candidates at pt %0d", n, k);
        clear();
        place(n, 4'(k));
        if (k > 1) place(3, 4'($urandom_range(k - 2) + 1));
        crossing();
      end
    end

    // SATURATION INSIDE ONE SLICE AND IN THE SUM
    step_name = "eight in one slice";
    clear();
    for (int p = 0; p < 8; p++) pt[2][p] = 4'd9;
    crossing();
    step_name = "two per slice";
    clear();
    for (int s = 0; s < 4; s++) pt[s][s] = 4'd4;
    for (int s = 0; s < 4; s++) pt[s][KPS-1] = 4'd12;
    crossing();
    step_name = "one per slice";
    clear();
    for (int s = 0; s < 4; s++) pt[s][KPS-1-s] = 4'(s + 1);
    crossing();

    // RANDOM CROSSINGS
    // Sparse crossings keep most counts below saturation.
    step_name = "random";
    for (int x = 0; x < RANDOM_XINGS; x++) begin
      clear();
      place($urandom_range(x % 3 == 0 ? 40 : 12), 4'd1);
      for (int s = 0; s < 4; s++) foreach (pt[s][p]) if (pt[s][p] != 0) pt[s][p] = 4'($urandom_range(14) + 1);
      crossing();
    end

    // RESET IN MID-TRAFFIC
    step_name = "reset";
    step();
    tim_phase = 4'd3;
    #300;
    rst_n = 1'b0;
    #3000;
    tim_run = 1'b0;
    tim_phase = 4'd0;
    @(posedge clk);
    #200;
    rst_n = 1'b1;
    step();
    tim_run = 1'b1;
    prev_valid = 1'b0;
    for (int x = 0; x < 4; x++) begin
      clear();
      place(10, 4'd7);
      crossing();
    end

    if (saturated_seen < 2) fail("saturation of every threshold not reached");
    $display("%s: %0d crossings checked", NAME, windows_checked);
    $display("PASS: %s", NAME);
    $finish(0);
  end

endmodule
