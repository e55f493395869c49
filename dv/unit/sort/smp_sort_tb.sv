`timescale 1ps / 1fs

module smp_sort_tb #(
    parameter int NUM_BARREL = 32,
    parameter int NUM_ENDCAP = 72,
    parameter int NX = 2000  // crossings in the stimulus files
);

  `include "smp_defs.vh"
  `include "smp_build.vh"

  localparam int NUM_SLICES = SMP_NUM_SLICES;
  localparam int NOUT = SMP_NUM_OUT;
  localparam int KPS = SMP_KPS;
  localparam int REC_W = SMP_REC_W;
  localparam int XING = SMP_CYC_PER_XING;
  localparam int RESULT_CYCLE = SMP_TX_START - 1;  // the output formatter adds the last cycle
  localparam int FIRST_SLICE = SMP_SLICE_START + 1;  // cycle of slice 0 on the input
  localparam int HOLD_LAST = RESULT_CYCLE + XING - 1;  // last cycle a result is held
  localparam int MAX_RESETS = 2;
  localparam longint WATCHDOG = 64'(NX) * XING + 2000;

  typedef logic [REC_W-1:0] rec_t;
  typedef logic [NOUT*REC_W-1:0] top_t;

  // STIMULUS AND EXPECTED VALUES
  rec_t stim_rec[NX*NUM_SLICES*KPS];
  rec_t exp_rec[NX*NOUT];
  top_t exp_top[NX];
  string xing_name[NX];

  // DUT
  logic clk_sys;
  // The bound checker samples the reset in its assertions as well.
  /* verilator lint_off SYNCASYNCNET */
  logic rst_sys_n;
  /* verilator lint_on SYNCASYNCNET */
  logic [3:0] tim_phase;
  logic [KPS*REC_W-1:0] dec_slice_rec_q;
  top_t srt_top_rec_q;

  initial begin
    clk_sys = 1'b0;
    forever #1136 clk_sys = ~clk_sys;
  end

  smp_sort #(
      .KPS        (KPS),
      .NOUT       (NOUT),
      .REC_W      (REC_W),
      .KEY_W      (SMP_KEY_W),
      .SLICE_START(SMP_SLICE_START)
  ) u_dut (
      .clk_sys        (clk_sys),
      .rst_sys_n      (rst_sys_n),
      .tim_phase      (tim_phase),
      .dec_slice_rec_q(dec_slice_rec_q),
      .srt_top_rec_q  (srt_top_rec_q)
  );

  // CROSSING BOOKKEEPING
  longint cycle = 0;
  longint xing_start[NX];  // cycle of phase 0, also when it fell in reset
  bit xing_abort[NX];  // a reset met the crossing between slice 0 and its hold
  int first_seen[NX];  // first and last cycle after the strobe showing the result
  int last_seen[NX];
  int checks = 0;
  int errors = 0;
  int checker_cycles = 0;

  function automatic logic [KPS*REC_W-1:0] garbage();
    logic [KPS*REC_W-1:0] value;
    for (int b = 0; b < KPS * REC_W; b += 32) value[b+:32] = $urandom;
    return value;
  endfunction

  // Records of a slice cycle without a crossing, at the end of the run. The
  // keys are kept distinct, as the decoder keeps them, so that the checker's
  // boundary checks hold, and every other bit is random.
  function automatic logic [KPS*REC_W-1:0] free_slice(int slice);
    logic [KPS*REC_W-1:0] value;
    value = garbage();
    for (int j = 0; j < KPS; j++) begin
      value[j*REC_W+SMP_REC_IDXN_LSB+:SMP_IDX_W] = SMP_IDX_W'(slice * KPS + j);
    end
    return value;
  endfunction

  function automatic logic [KPS*REC_W-1:0] slice_of(int xing, int slice);
    logic [KPS*REC_W-1:0] value;
    for (int j = 0; j < KPS; j++) begin
      value[j*REC_W+:REC_W] = stim_rec[(xing*NUM_SLICES+slice)*KPS+j];
    end
    return value;
  endfunction

  string test_name = "smp_sort_tb";

  task automatic fail(string reason);
    $display("FAIL: %s %s", test_name, reason);
    $fatal(1);
  endtask

  // Compare the held output with every crossing whose hold window is open.
  task automatic check_output(int last_xing);
    for (int x = last_xing; x >= 0 && x > last_xing - 4; x--) begin
      longint age = cycle - xing_start[x];
      if (srt_top_rec_q == exp_top[x]) begin
        if (first_seen[x] < 0) first_seen[x] = int'(age);
        last_seen[x] = int'(age);
      end
      if (!xing_abort[x] && age >= longint'(RESULT_CYCLE) && age <= longint'(HOLD_LAST)) begin
        checks++;
        if (srt_top_rec_q != exp_top[x]) begin
          errors++;
          if (errors <= 10) begin
            $display("crossing %0d (%s) cycle %0d after strobe:", x, xing_name[x], age);
            for (int i = 0; i < NOUT; i++) begin
              $display("  out %2d got %h expected %h", i, srt_top_rec_q[i*REC_W+:REC_W],
                       exp_top[x][i*REC_W+:REC_W]);
            end
          end
        end
      end
    end
  endtask

  // RUN
  // Inputs change just after the rising edge, like register outputs, and the
  // output is read at the falling edge.
  initial begin
    string stim_file;
    string exp_file;
    string names_file;
    string line;
    int reset_at[MAX_RESETS];
    int resets_done;
    int next_xing;  // next crossing to start
    int cur_xing;  // crossing of the current phase, -1 for none
    int phase;
    bit running;
    int idle;  // cycles with the phase held at 0 after a reset
    int fd;

    void'($value$plusargs("name=%s", test_name));
    if (!$value$plusargs("stim=%s", stim_file)) fail("no +stim");
    if (!$value$plusargs("exp=%s", exp_file)) fail("no +exp");
    if (!$value$plusargs("names=%s", names_file)) fail("no +names");
    for (int r = 0; r < MAX_RESETS; r++) begin
      if (!$value$plusargs($sformatf("reset%0d=%%d", r), reset_at[r])) reset_at[r] = -1;
    end
    $readmemh(stim_file, stim_rec, 0, NX * NUM_SLICES * KPS - 1);
    $readmemh(exp_file, exp_rec, 0, NX * NOUT - 1);
    fd = $fopen(names_file, "r");
    if (fd == 0) fail("cannot open names file");
    for (int x = 0; x < NX; x++) begin
      if ($fgets(line, fd) == 0) fail("names file shorter than the stimulus");
      xing_name[x] = line.substr(0, line.len() - 2);
      for (int i = 0; i < NOUT; i++) exp_top[x][i*REC_W+:REC_W] = exp_rec[x*NOUT+i];
      first_seen[x] = -1;
      last_seen[x]  = -1;
      xing_abort[x] = 1'b0;
    end
    if ($fgets(line, fd) != 0) fail("names file longer than the stimulus");
    $fclose(fd);

    // The power-up reset ends with the phase of slice 0, so slice 0 of
    // crossing 0 enters in the first cycle after reset. The first reset in traffic
    // restarts with a strobe in its first cycle, the second after a few idle
    // cycles.
    rst_sys_n = 1'b0;
    tim_phase = 4'd0;
    resets_done = 0;
    idle = 0;
    dec_slice_rec_q = garbage();
    repeat (5) @(posedge clk_sys);
    rst_sys_n <= 1'b1;
    running = 1'b1;
    phase = FIRST_SLICE;
    cur_xing = 0;
    xing_start[0] = -longint'(FIRST_SLICE);
    next_xing = 1;
    $display("sort tb: KPS %0d, REC_W %0d, result cycle %0d, %0d crossings", KPS, REC_W, RESULT_CYCLE,
             NX);

    while (next_xing < NX || cycle <= xing_start[NX-1] + longint'(HOLD_LAST) + 1) begin
      // Reset in traffic. Crossings in flight are not checked, and the phase
      // holds at 0 until the timing unit runs again.
      if (resets_done < MAX_RESETS && reset_at[resets_done] >= 0 &&
          cur_xing == reset_at[resets_done] && phase == 7) begin
        checker_cycles += u_dut.u_smp_sort_chk.checked_q;
        for (int x = 0; x < next_xing; x++) begin
          if (cycle <= xing_start[x] + longint'(HOLD_LAST)) xing_abort[x] = 1'b1;
        end
        rst_sys_n <= 1'b0;
        repeat ($urandom_range(
            12, 1
        )) begin
          tim_phase <= 4'd0;
          dec_slice_rec_q <= garbage();
          @(posedge clk_sys);
          cycle++;
        end
        rst_sys_n <= 1'b1;
        phase = 0;
        idle = (resets_done == 0) ? 0 : $urandom_range(3, 1);
        running = (idle == 0);
        cur_xing = -1;
        resets_done++;
      end

      if (running && phase == 0) begin
        cur_xing = (next_xing < NX) ? next_xing : -1;
        if (next_xing < NX) begin
          xing_start[next_xing] = cycle;
          next_xing++;
        end
      end

      tim_phase <= running ? 4'(phase) : 4'd0;
      if (running && phase >= FIRST_SLICE && phase < FIRST_SLICE + NUM_SLICES)
        dec_slice_rec_q <= (cur_xing >= 0) ? slice_of(cur_xing, phase - FIRST_SLICE) :
            free_slice(phase - FIRST_SLICE);
      else dec_slice_rec_q <= garbage();

      @(negedge clk_sys);
      check_output(next_xing - 1);
      @(posedge clk_sys);
      cycle++;
      if (cycle > WATCHDOG) fail("watchdog");

      if (running) phase = (phase + 1) % XING;
      else begin
        idle--;
        running = (idle == 0);
      end
    end
    checker_cycles += u_dut.u_smp_sort_chk.checked_q;
    report(resets_done);
  end

  // RESULTS
  task automatic report(int resets_done);
    int lat_min = 1 << 30;
    int lat_max = -1;
    int hold_min = 1 << 30;
    int hold_max = -1;
    int measured = 0;
    int aborted = 0;
    for (int x = 0; x < NX; x++) if (xing_abort[x]) aborted++;
    for (int x = 1; x + 1 < NX; x++) begin
      if (xing_abort[x] || exp_top[x] == exp_top[x-1] || exp_top[x] == exp_top[x+1]) continue;
      measured++;
      lat_min  = (first_seen[x] < lat_min) ? first_seen[x] : lat_min;
      lat_max  = (first_seen[x] > lat_max) ? first_seen[x] : lat_max;
      hold_min = (last_seen[x] < hold_min) ? last_seen[x] : hold_min;
      hold_max = (last_seen[x] > hold_max) ? last_seen[x] : hold_max;
    end
    $display("sort tb: %0d output checks, %0d errors, %0d crossings not checked (reset)", checks,
             errors, aborted);
    $display(
        "sort tb: result first held in cycle %0d..%0d, last held in cycle %0d..%0d after the strobe (%0d crossings)",
        lat_min, lat_max, hold_min, hold_max, measured);
    $display("sort tb: %0d resets in traffic, checker armed for %0d cycles", resets_done,
             checker_cycles);
    if (errors != 0) fail($sformatf("%0d output mismatches", errors));
    if (measured == 0 || checks < (NX - aborted) * XING) fail("too few checks");
    if (lat_min != RESULT_CYCLE || lat_max != RESULT_CYCLE)
      fail($sformatf("latency %0d..%0d, specified %0d", lat_min, lat_max, RESULT_CYCLE));
    if (hold_min != HOLD_LAST || hold_max != HOLD_LAST)
      fail($sformatf("hold ends %0d..%0d, specified %0d", hold_min, hold_max, HOLD_LAST));
    if (checker_cycles == 0) fail("checker never armed");
    if (u_dut.u_smp_sort_chk.failures != 0)
      fail($sformatf("%0d checker assertion failures", u_dut.u_smp_sort_chk.failures));
    $display("PASS: %s", test_name);
    $finish;
  endtask

endmodule

bind smp_sort smp_sort_chk #(
    .KPS(KPS),
    .NOUT(NOUT),
    .REC_W(REC_W),
    .KEY_W(KEY_W),
    .TOP_CYCLE(TOP_CYCLE),
    .SLICE_START(SLICE_START)
) u_smp_sort_chk (
    .clk_sys        (clk_sys),
    .rst_sys_n      (rst_sys_n),
    .tim_phase      (tim_phase),
    .dec_slice_rec_q(dec_slice_rec_q),
    .srt_top_load_q (srt_top_load_q),
    .srt_top_rec_q  (srt_top_rec_q)
);
