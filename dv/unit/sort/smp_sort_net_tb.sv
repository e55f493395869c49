`timescale 1ps / 1fs

module smp_sort_net_tb;

  // By the 0-1 principle, a comparator network that selects correctly on
  // every 0-1 input selects correctly on every input, so one-bit records
  // check the thesis tables exhaustively.

  localparam int S_LINES = 22;
  localparam int S_LEVELS = 12;
  localparam longint S_DELAY = 64'(S_LEVELS / 2);  // registers after every second level
  localparam int M_LINES = 32;
  localparam int M_LEVELS = 5;
  localparam int M_DELAY = (M_LEVELS + 1) / 2;  // first level odd, so the output is registered
  localparam int NOUT = 16;
  localparam longint WATCHDOG = (64'd1 << S_LINES) + 2000;

  logic clk_sys;
  logic [S_LINES-1:0] s_in;
  logic [NOUT-1:0] s_out;
  logic [M_LINES-1:0] m_in;
  logic [NOUT-1:0] m_out;
  longint cycle;
  int errors;

  initial begin
    clk_sys = 1'b0;
    forever #1136 clk_sys = ~clk_sys;
  end

  smp_sort_net #(
      .MERGE  (0),
      .TABLES (1),
      .LINES  (S_LINES),
      .KEYS_IN(S_LINES),
      .NOUT   (NOUT),
      .LEVELS (S_LEVELS),
      .FIRST  (0),
      .OUT_REG(1),
      .REC_W  (1),
      .KEY_W  (1)
  ) u_snet (
      .clk_sys    (clk_sys),
      .srt_in_rec (s_in),
      .srt_out_rec(s_out)
  );

  smp_sort_net #(
      .MERGE  (1),
      .TABLES (1),
      .LINES  (M_LINES),
      .KEYS_IN(M_LINES),
      .NOUT   (NOUT),
      .LEVELS (M_LEVELS),
      .FIRST  (1),
      .OUT_REG(1),
      .REC_W  (1),
      .KEY_W  (1)
  ) u_mnet (
      .clk_sys    (clk_sys),
      .srt_in_rec (m_in),
      .srt_out_rec(m_out)
  );

  task automatic fail(string reason);
    $display("FAIL: test-sort-tables %s", reason);
    $fatal(1);
  endtask

  // Ones first, as many as the input has, at most NOUT
  function automatic logic [NOUT-1:0] top_ones(int ones);
    return (ones >= NOUT) ? '1 : NOUT'((64'd1 << ones) - 1);
  endfunction

  initial begin
    logic [NOUT-1:0] m_hist[M_DELAY+1];
    int s_checks;
    int m_checks;
    int m_cases;

    errors = 0;
    s_checks = 0;
    m_checks = 0;
    m_cases = 0;
    cycle = 0;

    // Every 22-bit input, one per cycle
    for (longint v = 0; v < (64'd1 << S_LINES) + S_DELAY; v++) begin
      s_in <= S_LINES'(v);
      @(negedge clk_sys);
      if (v >= S_DELAY) begin
        s_checks++;
        if (s_out != top_ones($countones(S_LINES'(v - S_DELAY)))) begin
          errors++;
          if (errors <= 10) $display("S-network input %h gave %h", S_LINES'(v - S_DELAY), s_out);
        end
      end
      @(posedge clk_sys);
      cycle++;
      if (cycle > WATCHDOG) fail("watchdog");
    end

    // Every pair of sorted 0-1 lists, one per cycle
    for (int n = 0; n < (NOUT + 1) * (NOUT + 1) + M_DELAY; n++) begin
      automatic int a = n / (NOUT + 1);
      automatic int b = n % (NOUT + 1);
      if (n < (NOUT + 1) * (NOUT + 1)) begin
        m_in <= {top_ones(b), top_ones(a)};
        m_cases++;
      end
      m_hist[n%(M_DELAY+1)] = top_ones(a + b);
      @(negedge clk_sys);
      if (n >= M_DELAY) begin
        m_checks++;
        if (m_out != m_hist[(n-M_DELAY)%(M_DELAY+1)]) begin
          errors++;
          if (errors <= 10) $display("M-network case %0d gave %h", n - M_DELAY, m_out);
        end
      end
      @(posedge clk_sys);
      cycle++;
      if (cycle > WATCHDOG) fail("watchdog");
    end

    $display("sort tables: %0d S-network inputs, %0d M-network inputs, %0d errors", s_checks,
             m_checks, errors);
    if (errors != 0) fail($sformatf("%0d wrong selections", errors));
    if (s_checks != (1 << S_LINES) || m_checks != m_cases) fail("not every input checked");
    $display("PASS: test-sort-tables");
    $finish;
  end

endmodule
